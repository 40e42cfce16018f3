// Outstanding pieces of each global instruction slot
module gsc_lsu_return_count
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
#(
    localparam int unsigned PendingBits = $clog2(GroupLanes + 1)
) (
    input  logic                                          clk,
    input  logic                                          rst_ni,
    input  logic                                          issue_i,
    input  islot_t                                        issue_islot_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the lanes of a piece are counted, by the one-hot slots
    input  lookup_t                                       lookup_i,
    input  delivery_t                                     delivery_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  islot_mask_t                                   lookup_slots_i,
    input  islot_mask_t                                   delivery_slots_i,
    input  islot_mask_t                                   store_done_slots_i,
    input  logic                                          alloc_i,
    input  islot_t                                        alloc_islot_i,
    output logic        [InstrSlots-1:0][PendingBits-1:0] slot_pending_o,
    output logic        [InstrSlots-1:0][  MaxSlices-1:0] member_clear_o
);

  localparam int unsigned MemberBits = $clog2(Lanes + 1);

  // Member slices of a piece
  smask_t delivery_members;
  smask_t lookup_members;

  assign delivery_members = lane_members(delivery_i.lanes);
  assign lookup_members   = lane_members(lookup_i.lanes);

  // Pieces per slot
  logic [InstrSlots-1:0][PendingBits-1:0] slot_pending;
  logic [InstrSlots-1:0][PendingBits-1:0] pending_next;

  // The coalescer's issue comes late from its line compare, so the count
  // with and without it are formed first and the issue only selects
  logic [InstrSlots-1:0][PendingBits-1:0] pending_returned;
  logic [InstrSlots-1:0][PendingBits-1:0] pending_issued;

  always_comb begin
    for (int index = 0; index < InstrSlots; index++) begin
      pending_returned[index] = slot_pending[index] -
          PendingBits'(delivery_slots_i[index]) - PendingBits'(store_done_slots_i[index]);
      pending_issued[index] = pending_returned[index] + 1'b1;
      pending_next[index] = (issue_i && issue_islot_i == islot_t'(index)) ?
          pending_issued[index] : pending_returned[index];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) slot_pending <= '0;
    else slot_pending <= pending_next;
  end

  assign slot_pending_o = slot_pending;

  // Outstanding pieces per member
  //
  // The count is complete only after the last piece's lookup, which is when
  // the decision is made.
  logic [InstrSlots-1:0][MaxSlices-1:0][MemberBits-1:0] member_pending;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      member_pending <= '0;
    end else begin
      for (int index = 0; index < InstrSlots; index++) begin
        for (int slice = 0; slice < MaxSlices; slice++) begin
          member_pending[index][slice] <= member_pending[index][slice] +
              MemberBits'(lookup_slots_i[index] && lookup_members[slice]) -
              MemberBits'(delivery_slots_i[index] && delivery_members[slice]);
        end
      end
    end
  end

  // Members with nothing outstanding
  always_comb begin
    for (int index = 0; index < InstrSlots; index++) begin
      for (int slice = 0; slice < MaxSlices; slice++) begin
        member_clear_o[index][slice] = member_pending[index][slice] == '0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni)
      alloc_i |-> slot_pending[alloc_islot_i] == '0 && member_pending[alloc_islot_i] == '0)
  else $error("gsc_lsu_return_count: slot allocated with pieces outstanding");

  // Member count check
  logic member_underflow;

  always_comb begin
    member_underflow = 1'b0;
    for (int slice = 0; slice < MaxSlices; slice++) begin
      if (delivery_i.valid && delivery_members[slice] &&
          member_pending[delivery_i.islot][slice] == '0 &&
          !(lookup_i.valid && lookup_i.islot == delivery_i.islot && lookup_members[slice])) begin
        member_underflow = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) !member_underflow)
  else $error("gsc_lsu_return_count: delivery for a member with no piece looked up");
`endif

endmodule
