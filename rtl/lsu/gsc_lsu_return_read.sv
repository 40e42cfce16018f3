// Load return pick and read stage
//
// A slot is done when all its pieces are in, or, for a split-check load, when
// one of its members is ready. The pick takes the lowest done slot that is in
// neither later stage and works out its action through a one-hot mux, so the
// read stage registers all that the finish stage needs and no later stage
// decodes the slot number.
module gsc_lsu_return_read
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
#(
    localparam int unsigned PendingBits = $clog2(GroupLanes + 1)
) (
    input  logic                                     clk,
    input  logic                                     rst_ni,
    input  logic   [InstrSlots-1:0]                  slot_valid_i,
    input  logic   [InstrSlots-1:0]                  slot_store_i,
    input  logic   [InstrSlots-1:0]                  slot_precise_i,
    input  logic   [InstrSlots-1:0]                  slot_issued_i,
    input  logic   [InstrSlots-1:0]                  slot_error_i,
    input  logic   [InstrSlots-1:0]                  slot_lsplit_i,
    input  logic   [InstrSlots-1:0]                  slot_owed_i,
    input  logic   [InstrSlots-1:0]                  slot_lost_i,
    input  smask_t [InstrSlots-1:0]                  slot_finished_i,
    input  smask_t [InstrSlots-1:0]                  slot_failed_i,
    input  logic   [InstrSlots-1:0][PendingBits-1:0] slot_pending_i,
    input  logic   [InstrSlots-1:0][  MaxSlices-1:0] member_clear_i,
    input  cta_t   [InstrSlots-1:0]                  slot_cta_i,
    input  slot_t  [InstrSlots-1:0]                  slot_warp_i,
    input  smask_t [InstrSlots-1:0]                  slot_group_i,
    input  gmask_t [InstrSlots-1:0]                  slot_mask_i,
    input  logic   [   MaxCtas-1:0]                  killed_i,
    input  logic   [InstrSlots-1:0]                  finish_mask_i,
    input  logic                                     finish_accept_i,
    output logic   [InstrSlots-1:0]                  read_mask_o,
    output logic                                     read_release_o,
    output logic                                     read_advance_o,
    output logic                                     done_any_o,
    output islot_t                                   done_slot_o,
    output logic                                     done_writeback_o,
    output logic                                     done_fault_o,
    output smask_t                                   done_members_o,
    output gmask_t                                   done_lanes_o,
    output logic                                     done_last_o,
    output logic                                     done_pass_o,
    output smask_t                                   done_group_o,
    output slot_t                                    done_warp_o,
    output cta_t                                     done_cta_o
);

  typedef logic [InstrSlots-1:0] smask_slots_t;

  typedef enum logic [1:0] {
    ReadRelease,
    ReadWriteback,
    ReadFault
  } read_action_e;

  // Done slots
  //
  // A split-check load finishes member by member once its decision has left,
  // clean members first and failed members when the whole load is in.
  smask_slots_t                  whole_slots;
  smask_slots_t                  dead_slots;
  smask_t       [InstrSlots-1:0] ready_members;
  smask_slots_t                  done_slots;
  smask_slots_t                  pick_slots;
  smask_slots_t                  pick_first;
  islot_t                        pick_slot;
  logic                          pick_valid;
  smask_slots_t                  read_mask;

  always_comb begin
    for (int index = 0; index < InstrSlots; index++) begin
      whole_slots[index] = slot_valid_i[index] && slot_issued_i[index] &&
          slot_pending_i[index] == '0 && !slot_owed_i[index];
      // A slot that lost a piece to a failed target row is released like a
      // killed one, since its CTA's kill is on the way
      dead_slots[index] = killed_i[slot_cta_i[index]] || slot_lost_i[index];
      ready_members[index] = slot_group_i[index] & ~slot_finished_i[index] &
          ~slot_failed_i[index] & member_clear_i[index];
      done_slots[index] = (whole_slots[index] || (slot_valid_i[index] && slot_lsplit_i[index] &&
          !slot_owed_i[index] && !dead_slots[index] && ready_members[index] != '0));
    end
    pick_slots = done_slots & ~read_mask & ~finish_mask_i;
    pick_first = pick_slots & (~pick_slots + 1'b1);
    pick_slot  = '0;
    for (int index = InstrSlots - 1; index >= 0; index--) begin
      if (pick_slots[index]) pick_slot = islot_t'(index);
    end
  end

  // Picked slot
  logic   pick_whole;
  logic   pick_killed;
  logic   pick_lsplit;
  logic   pick_error;
  logic   pick_store;
  logic   pick_precise;
  smask_t pick_ready;
  smask_t pick_group;
  smask_t pick_finished;
  gmask_t pick_mask;
  slot_t  pick_warp;
  cta_t   pick_cta;

  always_comb begin
    pick_whole = (pick_first & whole_slots) != '0;
    pick_killed = (pick_first & dead_slots) != '0;
    pick_lsplit = (pick_first & slot_lsplit_i) != '0;
    pick_error = (pick_first & slot_error_i) != '0;
    pick_store = (pick_first & slot_store_i) != '0;
    pick_precise = (pick_first & slot_precise_i) != '0;
    pick_ready = '0;
    pick_group = '0;
    pick_finished = '0;
    pick_mask = '0;
    pick_warp = '0;
    pick_cta = '0;
    for (int index = 0; index < InstrSlots; index++) begin
      if (pick_first[index]) begin
        pick_ready |= ready_members[index];
        pick_group |= slot_group_i[index];
        pick_finished |= slot_finished_i[index];
        pick_mask |= slot_mask_i[index];
        pick_warp |= slot_warp_i[index];
        pick_cta |= slot_cta_i[index];
      end
    end
  end

  // Action of the picked slot
  read_action_e pick_action;
  smask_t       pick_members;
  logic         pick_last;
  logic         pick_pass;

  always_comb begin
    pick_action = ReadRelease;
    pick_members = pick_group;
    pick_last = 1'b1;
    pick_pass = 1'b0;
    if (pick_killed) begin
      pick_action = ReadRelease;
    end else if (pick_lsplit) begin
      if (pick_ready != '0) begin
        pick_action = ReadWriteback;
        pick_members = pick_ready;
        pick_last = (pick_group & ~pick_finished & ~pick_ready) == '0;
      end else begin
        // Only failed members are left. With precise mode off the whole
        // issuing group halts, as for any other load.
        pick_action  = ReadFault;
        pick_members = pick_precise ? pick_group & ~pick_finished : pick_group;
      end
    end else if (pick_error) begin
      pick_action = ReadFault;
    end else if (!pick_store) begin
      pick_action = ReadWriteback;
    end else begin
      pick_pass = pick_precise;
    end
  end

  // A dead slot that is not whole waits for its last piece
  assign pick_valid = pick_slots != '0 && !(pick_killed && !pick_whole);

  // Read stage
  logic         done_any;
  islot_t       done_slot;
  read_action_e done_action;
  smask_t       done_members;
  smask_t       done_group;
  slot_t        done_warp;
  cta_t         done_cta;
  logic         read_take;
  logic         read_release;

  assign read_release = done_any && done_action == ReadRelease;
  assign read_advance_o = done_any && done_action != ReadRelease && finish_accept_i;
  assign read_take = !done_any || read_release || finish_accept_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      done_any  <= 1'b0;
      read_mask <= '0;
    end else if (read_take) begin
      done_any  <= pick_valid;
      read_mask <= pick_valid ? pick_first : '0;
    end
  end

  // Read stage payload
  always_ff @(posedge clk) begin
    if (read_take) begin
      done_slot    <= pick_slot;
      done_action  <= pick_action;
      done_members <= pick_members;
      done_lanes_o <= pick_mask & member_lanes(pick_members);
      done_last_o  <= pick_last;
      done_pass_o  <= pick_pass;
      done_group   <= pick_group;
      done_warp    <= pick_warp;
      done_cta     <= pick_cta;
    end
  end

  // Read stage outputs
  assign read_mask_o = read_mask;
  assign read_release_o = read_release;
  assign done_any_o = done_any;
  assign done_slot_o = done_slot;
  assign done_writeback_o = done_action == ReadWriteback;
  assign done_fault_o = done_action == ReadFault;
  assign done_members_o = done_members;
  assign done_group_o = done_group;
  assign done_warp_o = done_warp;
  assign done_cta_o = done_cta;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni)
      read_mask == (done_any ? smask_slots_t'(1) << done_slot : '0))
  else $error("gsc_lsu_return_read: read mask differs from the read stage slot");
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_any |-> slot_valid_i[done_slot] && (whole_slots[done_slot] ||
      (slot_lsplit_i[done_slot] && !slot_owed_i[done_slot])))
  else $error("gsc_lsu_return_read: picked slot is not done");
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_any && done_action != ReadRelease |-> whole_slots[done_slot] ||
      ready_members[done_slot] != '0)
  else $error("gsc_lsu_return_read: picked slot has nothing to finish");
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_any && done_action == ReadRelease |-> whole_slots[done_slot])
  else $error("gsc_lsu_return_read: slot released before its last piece");
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_any && done_action == ReadWriteback && slot_lsplit_i[done_slot] |->
      done_members != '0 && (done_members & ~ready_members[done_slot]) == '0)
  else $error("gsc_lsu_return_read: read stage holds a member that is not ready");
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_any |-> done_cta == slot_cta_i[done_slot] && done_warp == slot_warp_i[done_slot])
  else $error("gsc_lsu_return_read: read stage copy of the slot is stale");
`endif

endmodule
