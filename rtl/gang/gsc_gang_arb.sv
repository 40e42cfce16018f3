// Ordered-path group arbiter
//
// Candidates are every (slot, slice set) pair a group can take: each slice
// alone, the two pairs and all four. The group granted last cycle is masked,
// because its collectors only drop their request at the end of the cycle in
// which they see the grant. Groups of a dead CTA are never granted, because
// their collectors are flushed.
module gsc_gang_arb
  import gsc_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg
) (
    input  logic                      clk,
    /* verilator lint_off SYNCASYNCNET */  // the synchronous use is the assertions' disable
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  warp_vec_t                 dead_i,
    input  ord_req_t  [MaxSlices-1:0] ord_req_i,
    input  logic                      lsu_ready_i,
    output ord_gnt_t                  ord_gnt_o
);

  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned NumSlots = Cfg.warps_per_slice;
  localparam int unsigned NumSets = 7;
  localparam int unsigned NumCand = MaxSlots * NumSets;
  localparam smask_t [NumSets-1:0] SliceSets = {
    4'b1111, 4'b1100, 4'b0011, 4'b1000, 4'b0100, 4'b0010, 4'b0001
  };

  logic [NumCand-1:0] eligible;
  logic [NumCand-1:0] grant;
  logic               grant_any;

  always_comb begin
    for (int t = 0; t < MaxSlots; t++) begin
      for (int c = 0; c < NumSets; c++) begin
        eligible[t*NumSets+c] = (t < NumSlots) && lsu_ready_i;
        for (int s = 0; s < MaxSlices; s++) begin
          if (SliceSets[c][s]) begin
            if (s >= NumSlices || !ord_req_i[s].ready[t] || ord_req_i[s].group[t] != SliceSets[c] ||
                dead_i[warp_id(
                    slice_t'(s), slot_t'(t)
                )]) begin
              eligible[t*NumSets+c] = 1'b0;
            end
          end
        end
        if (ord_gnt_o.valid && ord_gnt_o.slot == slot_t'(t) &&
            (ord_gnt_o.group & SliceSets[c]) != '0) begin
          eligible[t*NumSets+c] = 1'b0;
        end
      end
    end
  end

  gsc_rr_arb #(
      .N(NumCand)
  ) u_rr (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .advance_i(1'b1),
      .gnt_o    (grant),
      .valid_o  (grant_any)
  );

  // One-hot grant to slot and slice set
  slot_t  grant_slot;
  smask_t grant_group;

  always_comb begin
    grant_slot  = '0;
    grant_group = '0;
    for (int t = 0; t < MaxSlots; t++) begin
      for (int c = 0; c < NumSets; c++) begin
        if (grant[t*NumSets+c]) begin
          grant_slot  = grant_slot | slot_t'(t);
          grant_group = grant_group | SliceSets[c];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_gnt_o <= '0;
    end else begin
      ord_gnt_o.valid <= grant_any;
      ord_gnt_o.slot  <= grant_slot;
      ord_gnt_o.group <= grant_group;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(grant))
  else $error("gsc_gang_arb: two groups granted in one cycle");

  assert property (@(posedge clk) disable iff (!rst_ni) grant_any |-> lsu_ready_i)
  else $error("gsc_gang_arb: grant while the LSU is not ready");
`endif

endmodule
