// Issue readiness of the buffer heads and the gang pick. We register which
// heads are free of hazards, mask that copy with this cycle's picks and kills,
// and hand the lone warps to the slice schedulers. Joined gangs go through the
// gang arbiter, which skips a gang whose LSU-path head meets a full share.
module gsc_decode_issue #(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset as their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input gsc_pkg::warp_vec_t                         head_valid_i,
    input gsc_pkg::warp_vec_t                         head_fault_i,
    input gsc_pkg::gang_e     [gsc_pkg::MaxWarps-1:0] width_i,
    input gsc_pkg::warp_vec_t                         gang_free_i,
    input gsc_pkg::warp_vec_t                         hazard_free_i,
    input gsc_pkg::warp_vec_t                         killing_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the gang leaders' heads count
    input gsc_pkg::warp_vec_t                         lsu_head_i,
    input gsc_pkg::warp_vec_t                         load_store_head_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Slice schedulers
    output gsc_pkg::warp_vec_t                                                 lone_ready_o,
    output logic               [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] gang_ready_o,
    input  logic               [gsc_pkg::MaxSlices-1:0]                        pick_valid_i,
    input  gsc_pkg::slot_t     [gsc_pkg::MaxSlices-1:0]                        pick_slot_i,
    input  logic               [gsc_pkg::MaxSlices-1:0]                        can_take_i,
    input  logic               [gsc_pkg::MaxSlices-1:0]                        starve_i,
    input  logic               [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] gang_starve_i,
    input  logic               [gsc_pkg::MaxSlices-1:0]                        ord_full_next_i,
    input  logic               [gsc_pkg::MaxSlices-1:0]                        stalled_i,
    output logic               [gsc_pkg::MaxSlices-1:0]                        ord_claim_o,
    output logic               [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] gang_held_o,
    output logic               [gsc_pkg::MaxSlices-1:0]                        gang_held_here_o,
    output logic               [gsc_pkg::MaxSlices-1:0]                        gang_held_other_o,

    // Gang loads per slice
    output logic           [gsc_pkg::MaxSlices-1:0] gang_load_o,
    output gsc_pkg::slot_t [gsc_pkg::MaxSlices-1:0] gang_slot_o,
    output gsc_pkg::warp_t [gsc_pkg::MaxSlices-1:0] gang_leader_o,
    output logic                                    take_four_o,
    output gsc_pkg::slot_t                          four_slot_o,
    output gsc_pkg::slot_t [                   1:0] pair_slot_o
);

  import gsc_pkg::*;

  localparam int unsigned Slices = Cfg.num_slices;

  typedef logic [MaxSlots-1:0] slot_vec_t;

  // Ready heads

  // Readiness is registered to keep the scoreboard off the issue path, so a
  // warp picked in the last cycle sits out one cycle until the copy sees its
  // new head.
  warp_vec_t lone_next;
  slot_vec_t four_next;
  slot_vec_t [1:0] pair_next;
  warp_vec_t lone_ready_q;
  slot_vec_t four_ready_q;
  slot_vec_t [1:0] pair_ready_q;
  warp_vec_t picked;
  warp_vec_t picked_q;
  warp_vec_t lone_ready;
  slot_vec_t four_ready;
  slot_vec_t [1:0] pair_ready;

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      lone_next[w] = head_valid_i[w] && !head_fault_i[w] && width_i[w] == GangOne &&
          hazard_free_i[w];
    end

    for (int t = 0; t < MaxSlots; t++) begin
      four_next[t] = (Slices >= 4) && head_valid_i[t] && !head_fault_i[t] &&
          width_i[t] == GangFour && gang_free_i[t] && gang_free_i[MaxSlots+t] &&
          gang_free_i[2*MaxSlots+t] && gang_free_i[3*MaxSlots+t];
      for (int p = 0; p < 2; p++) begin
        pair_next[p][t] = (Slices >= 2 * p + 2) && head_valid_i[2*p*MaxSlots+t] &&
            !head_fault_i[2*p*MaxSlots+t] && width_i[2*p*MaxSlots+t] == GangTwo &&
            gang_free_i[2*p*MaxSlots+t] && gang_free_i[(2*p+1)*MaxSlots+t];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lone_ready_q <= '0;
      four_ready_q <= '0;
      pair_ready_q <= '0;
      picked_q <= '0;
    end else begin
      lone_ready_q <= lone_next;
      four_ready_q <= four_next;
      pair_ready_q <= pair_next;
      picked_q <= picked;
    end
  end

  // We mask the copy again, because it predates this cycle's kills and
  // dropped entries.
  always_comb begin
    lone_ready = lone_ready_q & ~picked_q & ~killing_i & head_valid_i;
    for (int t = 0; t < MaxSlots; t++) begin
      four_ready[t] = four_ready_q[t] && head_valid_i[t] && !killing_i[t] && !picked_q[t] &&
          !picked_q[MaxSlots+t] && !picked_q[2*MaxSlots+t] && !picked_q[3*MaxSlots+t];
      for (int p = 0; p < 2; p++) begin
        pair_ready[p][t] = pair_ready_q[p][t] && head_valid_i[2*p*MaxSlots+t] &&
            !killing_i[2*p*MaxSlots+t] && !picked_q[2*p*MaxSlots+t] &&
            !picked_q[(2*p+1)*MaxSlots+t];
      end
    end
  end

  always_comb begin
    lone_ready_o = lone_ready;
    gang_ready_o = '0;
    gang_ready_o[0] = four_ready | pair_ready[0];
    gang_ready_o[2] = pair_ready[1];
  end

  // Gang arbitration

  // Gang hold
  slot_vec_t four_held;
  slot_vec_t [1:0] pair_held;
  slot_vec_t four_open;
  slot_vec_t [1:0] pair_open;
  slot_vec_t four_load;
  slot_vec_t [1:0] pair_load;

  // Slice limits and stalls
  logic [MaxSlices-1:0] ord_full_q;
  logic [MaxSlices-1:0] stalled_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_full_q <= '0;
      stalled_q  <= '0;
    end else begin
      ord_full_q <= ord_full_next_i;
      stalled_q  <= stalled_i;
    end
  end

  // Starved gangs
  slot_vec_t four_starving;
  slot_vec_t [1:0] pair_starving;
  slot_vec_t four_starving_q;
  slot_vec_t [1:0] pair_starving_q;

  always_comb begin
    four_starving = four_ready & lsu_head_i[MaxSlots-1:0] & gang_starve_i[0];
    for (int p = 0; p < 2; p++) begin
      pair_starving[p] = pair_ready[p] & lsu_head_i[2*p*MaxSlots+:MaxSlots] & gang_starve_i[2*p];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      four_starving_q <= '0;
      pair_starving_q <= '0;
    end else begin
      four_starving_q <= four_starving;
      pair_starving_q <= pair_starving;
    end
  end

  // Four and pair turns
  slot_vec_t four_seen;
  slot_vec_t [1:0] pair_seen;
  logic four_starved_d;
  logic four_starved_q;
  logic [1:0] pair_starved;
  logic four_entering;
  logic [1:0] pair_entering;
  logic [1:0] pair_turn_d;
  logic [1:0] pair_turn_q;

  // The ORs read registered terms to keep the heads off the hold flops, so the
  // turns see a gang as starved a cycle after its flag. A head dropped by an
  // LSU halt stays in for that cycle.
  always_comb begin
    for (int t = 0; t < MaxSlots; t++) begin
      four_seen[t] = four_starving_q[t] && !killing_i[t] && !picked_q[t] &&
          !picked_q[MaxSlots+t] && !picked_q[2*MaxSlots+t] && !picked_q[3*MaxSlots+t];
      for (int p = 0; p < 2; p++) begin
        pair_seen[p][t] = pair_starving_q[p][t] && !killing_i[2*p*MaxSlots+t] &&
            !picked_q[2*p*MaxSlots+t] && !picked_q[(2*p+1)*MaxSlots+t];
      end
    end

    four_starved_d = four_seen != '0;
    four_entering  = (four_load & lsu_head_i[MaxSlots-1:0]) != '0;
    for (int p = 0; p < 2; p++) begin
      pair_starved[p]  = pair_seen[p] != '0;
      pair_entering[p] = (pair_load[p] & lsu_head_i[2*p*MaxSlots+:MaxSlots]) != '0;
      if (pair_turn_q[p]) pair_turn_d[p] = !pair_entering[p] && pair_starved[p];
      else pair_turn_d[p] = four_entering && pair_starved[p];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      four_starved_q <= 1'b0;
      pair_turn_q <= '0;
    end else begin
      four_starved_q <= four_starved_d;
      pair_turn_q <= pair_turn_d;
    end
  end

  // We register the hold from this cycle's heads and the next cycle's limits
  // and stalls, to keep them off the gang pick. The limits get flops of their
  // own, so the late limits load three flops and the grant reaches only the
  // turns.
  slot_vec_t [1:0] lead_lsu_q;
  logic            four_full_q;
  logic      [1:0] pair_full_q;
  logic            four_hold_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lead_lsu_q  <= '0;
      four_full_q <= 1'b0;
      pair_full_q <= '0;
      four_hold_q <= 1'b0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        lead_lsu_q[p]  <= lsu_head_i[2*p*MaxSlots+:MaxSlots];
        pair_full_q[p] <= ord_full_next_i[2*p+:2] != 2'b00;
      end
      four_full_q <= ord_full_next_i != '0;
      four_hold_q <= four_starved_d && stalled_i == '0;
    end
  end

  always_comb begin
    four_held = lead_lsu_q[0] & {MaxSlots{four_full_q || pair_turn_q != '0}};
    for (int p = 0; p < 2; p++) begin
      pair_held[p] = lead_lsu_q[p] & {MaxSlots{pair_full_q[p] || (four_hold_q && !pair_turn_q[p])}};
    end
  end

  // We raise no claim with a stalled member, because a stalled slice cannot
  // drain and the claim would keep the other members' lone heads out.
  logic four_limit;
  logic [1:0] pair_limit;

  always_comb begin
    four_limit = ord_full_q != '0 && stalled_q == '0;
    for (int p = 0; p < 2; p++) begin
      pair_limit[p] = ord_full_q[2*p+:2] != 2'b00 && stalled_q[2*p+:2] == 2'b00;
    end

    ord_claim_o = '0;
    for (int t = 0; t < MaxSlots; t++) begin
      if (four_ready[t] && four_held[t] && four_limit && gang_starve_i[0][t]) ord_claim_o = '1;
      for (int p = 0; p < 2; p++) begin
        if (pair_ready[p][t] && pair_held[p][t] && pair_limit[p] && gang_starve_i[2*p][t]) begin
          ord_claim_o[2*p+:2] = 2'b11;
        end
      end
    end
    four_open = four_ready & ~four_held;
    for (int p = 0; p < 2; p++) pair_open[p] = pair_ready[p] & ~pair_held[p];
  end

  // Held heads, events and watchdog
  logic [MaxSlices-1:0] live_limit;
  logic four_full;
  logic [1:0] pair_full;

  always_comb begin
    live_limit = ord_full_q & ~stalled_q;
    four_full  = live_limit != '0;
    for (int p = 0; p < 2; p++) begin
      pair_full[p] = live_limit[2*p+:2] != 2'b00 ||
          (four_starved_q && !pair_turn_q[p] && stalled_q == '0 && four_full);
    end

    gang_held_o = '0;
    gang_held_here_o = '0;
    gang_held_other_o = '0;
    for (int t = 0; t < MaxSlots; t++) begin
      if (four_ready[t] && four_held[t]) begin
        if (four_full) begin
          gang_held_o[0][t] = 1'b1;
          gang_held_here_o  = '1;
        end
        if (!four_full || !load_store_head_i[t]) gang_held_other_o = '1;
      end
      for (int p = 0; p < 2; p++) begin
        if (pair_ready[p][t] && pair_held[p][t]) begin
          if (pair_full[p]) begin
            gang_held_o[2*p][t] = 1'b1;
            gang_held_here_o[2*p+:2] = 2'b11;
          end
          if (!pair_full[p] || !load_store_head_i[2*p*MaxSlots+t]) begin
            gang_held_other_o[2*p+:2] = 2'b11;
          end
        end
      end
    end
  end

  gsc_decode_gang u_gang (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .four_ready_i (four_open),
      .pair_ready_i (pair_open),
      .can_take_i   (can_take_i),
      .starve_i     (starve_i),
      .gang_starve_i(gang_starve_i),
      .load_o       (gang_load_o),
      .four_load_o  (four_load),
      .pair_load_o  (pair_load),
      .slot_o       (gang_slot_o),
      .leader_o     (gang_leader_o),
      .take_four_o  (take_four_o),
      .four_slot_o  (four_slot_o),
      .pair_slot_o  (pair_slot_o)
  );

  // A slice that takes a gang drops its lone pick
  always_comb begin
    picked = '0;
    for (int s = 0; s < MaxSlices; s++) begin
      if (gang_load_o[s]) picked[warp_id(slice_t'(s), gang_slot_o[s])] = 1'b1;
      else if (pick_valid_i[s]) picked[warp_id(slice_t'(s), pick_slot_i[s])] = 1'b1;
    end
  end

  // Checks
`ifndef SYNTHESIS
  for (genvar s = 0; s < MaxSlices; s++) begin : g_slice_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     pick_valid_i[s] |-> lone_ready[warp_id(slice_t'(s), pick_slot_i[s])])
    else $error("gsc_decode_issue: lone pick of a warp that is not ready");
  end

  // Registered holds
  for (genvar t = 0; t < MaxSlots; t++) begin : g_hold_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     four_ready[t] |->
                     four_held[t] == (lsu_head_i[t] && (ord_full_q != '0 || pair_turn_q != '0)))
    else $error("gsc_decode_issue: registered hold of the gang of four at slot %0d out of step", t);
    for (genvar p = 0; p < 2; p++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_ni)
                       pair_ready[p][t] |->
                       pair_held[p][t] == (lsu_head_i[2*p*MaxSlots+t] &&
                                           (ord_full_q[2*p+:2] != '0 ||
                                            four_starved_q && !pair_turn_q[p] && stalled_q == '0)))
      else $error("gsc_decode_issue: registered hold of pair %0d at slot %0d out of step", p, t);
    end
  end

  // Claims
  for (genvar s = 0; s < MaxSlices; s++) begin : g_claim_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     ord_claim_o[s] |-> ord_full_q != '0 && stalled_q[s] == 1'b0)
    else $error("gsc_decode_issue: slice %0d claimed without a limit or while stalled", s);
    assert property (@(posedge clk) disable iff (!rst_ni)
                     ord_claim_o[s] |-> (four_ready & gang_starve_i[0]) != '0 ||
                                        (pair_ready[s/2] & gang_starve_i[s&2]) != '0)
    else $error("gsc_decode_issue: slice %0d claimed without a ready starved gang", s);
  end

  // Registered starvation terms
  slot_vec_t [1:0] gang_flag;

  always_comb begin
    for (int h = 0; h < 2; h++) gang_flag[h] = gang_starve_i[2*h] & gang_ready_o[2*h];
  end

  for (genvar t = 0; t < MaxSlots; t++) begin : g_starved_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     four_seen[t] && head_valid_i[t] |-> four_starving[t])
    else $error("gsc_decode_issue: registered starvation of the gang of four at slot %0d stale", t);
    assert property (@(posedge clk) disable iff (!rst_ni)
                     four_starving[t] && !four_starving_q[t] |-> !$past(gang_flag[0][t]))
    else $error("gsc_decode_issue: starvation of the gang of four at slot %0d registered late", t);
    for (genvar p = 0; p < 2; p++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_ni)
                       pair_seen[p][t] && head_valid_i[2*p*MaxSlots+t] |-> pair_starving[p][t])
      else $error("gsc_decode_issue: registered starvation of pair %0d at slot %0d stale", p, t);
      assert property (@(posedge clk) disable iff (!rst_ni)
                       pair_starving[p][t] && !pair_starving_q[p][t] |->
                       !$past(gang_flag[p][t]))
      else $error("gsc_decode_issue: starvation of pair %0d at slot %0d registered late", p, t);
    end
  end

  // Pairs' turn
  if (Slices < 4) begin : g_no_four_check
    assert property (@(posedge clk) disable iff (!rst_ni) pair_turn_q == '0)
    else $error("gsc_decode_issue: pairs' turn in a build without gangs of four");
  end
  assert property (@(posedge clk) disable iff (!rst_ni) !(four_entering && pair_entering != '0))
  else $error("gsc_decode_issue: gang of four and pair entering in one cycle");
`endif

endmodule
