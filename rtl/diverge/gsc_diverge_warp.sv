// Running context of one narrow warp. The split being fetched, the live mask and the barrier wait sit here in
// flops, and everything else of the warp lives in its table row. An advance
// moves the context PC, and only a control instruction, a park, the
// initialization or a re-join becomes a table event. The context stays
// invalid until the event loads the next split from the row.
module gsc_diverge_warp
  import gsc_pkg::*;
  import gsc_diverge_pkg::*;
(
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */  // the synchronous use is the assertions' disable
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic   init_i,
    input pc_t    init_pc_i,
    input lmask_t init_live_i,
    input logic   init_merge_en_i,
    input logic   kill_i,
    input logic   halt_i,
    input logic   halt_done_i,

    input logic   adv_i,
    input split_t adv_split_i,
    input pc_t    adv_pc_i,
    input logic   adv_ctrl_i,
    input logic   adv_park_i,
    input logic   adv_lead_i,

    input logic   res_i,
    input logic   res_ganged_i,
    input logic   exit_i,
    input lmask_t exit_lanes_i,

    input logic      epoch_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the caller has matched the slot
    input ctx_load_t load_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      busy_i,
    input logic      gang_rejoin_i,

    input logic lsplit_check_i,
    input logic lsplit_valid_i,
    input logic lsplit_split_i,
    input logic lsplit_rejoin_i,

    output logic   ctx_valid_o,
    output split_t ctx_split_o,
    output pc_t    ctx_pc_o,
    output lmask_t ctx_mask_o,
    output logic   ctx_linked_o,
    output logic   ctx_stop_valid_o,
    output pc_t    ctx_stop_pc_o,

    output lmask_t live_o,
    output logic   live_any_o,
    output logic   running_o,
    output logic   dead_o,
    output logic   drop_o,
    output logic   merge_en_o,
    output logic   halting_o,
    output logic   blocked_o,
    output logic   gang_parked_o,
    output logic   lead_owed_o,
    output logic   park_req_o,
    output logic   rejoin_req_o,
    output logic   lsplit_o,
    output logic   lsplit_parked_o,
    output logic   lsplit_start_o
);

  typedef enum logic [1:0] {
    CtxNone  = 2'd0,
    CtxReady = 2'd1,
    CtxCtrl  = 2'd2,
    CtxWait  = 2'd3
  } ctx_state_e;

  ctx_state_e state_q;
  ctx_state_e state_d;
  split_t     split_q;
  split_t     split_d;
  pc_t        pc_q;
  pc_t        pc_d;
  lmask_t     mask_q;
  lmask_t     mask_d;
  logic       linked_q;
  logic       linked_d;
  logic       stop_valid_q;
  logic       stop_valid_d;
  pc_t        stop_pc_q;
  pc_t        stop_pc_d;
  logic       epoch_q;
  logic       epoch_d;
  logic       all_wait_q;
  logic       all_wait_d;

  lmask_t     live_q;
  lmask_t     live_d;
  logic       live_any_q;
  logic       dead_q;
  logic       dead_d;
  logic       halting_q;
  logic       halting_d;
  logic       merge_en_q;
  logic       gang_parked_q;
  logic       gang_parked_d;

  // An advance still owed by decode after its resolution overtook it
  logic       skip_q;
  logic       skip_d;
  logic       skip_lead_q;
  logic       skip_lead_d;

  // Load-split decision
  //
  // The LSU's decision waits here until the load's own advance has put the
  // context in the Ctrl state. A decision for a member that has no
  // split-check load outstanding is dropped.
  logic       expect_q;
  logic       expect_d;
  logic       decide_q;
  logic       decide_d;
  logic       decide_split_q;
  logic       decide_split_d;
  logic       lsplit_q;
  logic       lsplit_d;
  logic       lsplit_parked_q;
  logic       lsplit_parked_d;

  logic       running;
  logic       adv_go;
  logic       adv_skip;
  logic       adv_move;
  logic       park;
  logic       res_go;
  logic       halt_go;
  logic       decide_take;
  logic       decide_any;
  logic       decide_split;
  logic       decide_go;
  logic       lsplit_park;

  assign running = (live_q != '0) && !halting_q && !dead_q;
  assign adv_go = adv_i && running;
  assign adv_skip = adv_go && skip_q && (adv_lead_i == skip_lead_q);
  assign adv_move = adv_go && !adv_skip;
  assign park = adv_move && !adv_ctrl_i && !adv_park_i && stop_valid_q && (adv_pc_i == stop_pc_q);
  assign res_go = res_i && running;
  assign halt_go = halt_i && running;

  assign decide_take = lsplit_valid_i && expect_q && running;
  assign decide_any = decide_q || decide_take;
  assign decide_split = decide_q ? decide_split_q : lsplit_split_i;
  assign decide_go = decide_any && (state_q == CtxCtrl) && !skip_q;
  assign lsplit_park = adv_move && adv_park_i;

  always_comb begin
    state_d         = state_q;
    split_d         = split_q;
    pc_d            = pc_q;
    mask_d          = mask_q;
    linked_d        = linked_q;
    stop_valid_d    = stop_valid_q;
    stop_pc_d       = stop_pc_q;
    epoch_d         = epoch_q;
    all_wait_d      = all_wait_q;
    live_d          = live_q;
    dead_d          = dead_q;
    halting_d       = halting_q;
    gang_parked_d   = gang_parked_q;
    skip_d          = skip_q;
    skip_lead_d     = skip_lead_q;
    expect_d        = expect_q;
    decide_d        = decide_any;
    decide_split_d  = decide_split;
    lsplit_d        = lsplit_q;
    lsplit_parked_d = lsplit_parked_q;

    // Barrier release
    //
    // The comparison runs every cycle, so a release that lands while the
    // arrival is still queued is kept.
    if (state_q == CtxWait && epoch_i != epoch_q) state_d = CtxReady;

    // Context load at the end of an event
    if (load_i.valid) begin
      state_d       = load_i.ready ? CtxReady : (load_i.waiting ? CtxWait : CtxNone);
      split_d       = load_i.split;
      pc_d          = load_i.pc;
      mask_d        = load_i.mask;
      linked_d      = load_i.linked;
      stop_valid_d  = load_i.stop_valid;
      stop_pc_d     = load_i.stop_pc;
      epoch_d       = load_i.epoch;
      all_wait_d    = load_i.all_wait;
      gang_parked_d = load_i.gang_parked;
    end

    // Fetch advance
    if (adv_skip) begin
      skip_d = 1'b0;
    end else if (adv_go) begin
      pc_d = adv_pc_i;
      if (adv_ctrl_i) begin
        state_d = CtxCtrl;
      end else if (park || lsplit_park) begin
        state_d = CtxNone;
      end
    end

    // Load-split decision and park
    //
    // The decision and the park in front of an ordered instruction stay in
    // the context flops, because the member keeps its one split.
    if (lsplit_check_i && running) expect_d = 1'b1;
    if (decide_take) expect_d = 1'b0;
    if (decide_go) begin
      state_d  = CtxReady;
      decide_d = 1'b0;
      lsplit_d = decide_split;
    end
    if (lsplit_park) lsplit_parked_d = 1'b1;

    // Resolution from the ordered path, which can beat decode's advance
    if (res_go) begin
      state_d = CtxNone;
      if (state_q != CtxCtrl && !(adv_move && adv_ctrl_i)) begin
        skip_d      = 1'b1;
        skip_lead_d = res_ganged_i;
      end
    end
    if (exit_i && running) live_d = live_q & ~exit_lanes_i;

    if (gang_rejoin_i) gang_parked_d = 1'b0;

    if (lsplit_rejoin_i && lsplit_q) begin
      lsplit_d        = 1'b0;
      lsplit_parked_d = 1'b0;
      if (lsplit_parked_q) state_d = CtxReady;
    end

    // Entry, kill and halt override the rest
    if (init_i) begin
      state_d         = CtxNone;
      pc_d            = init_pc_i;
      live_d          = init_live_i;
      dead_d          = 1'b0;
      halting_d       = 1'b0;
      gang_parked_d   = 1'b0;
      skip_d          = 1'b0;
      expect_d        = 1'b0;
      decide_d        = 1'b0;
      lsplit_d        = 1'b0;
      lsplit_parked_d = 1'b0;
    end else if (kill_i) begin
      state_d         = CtxNone;
      live_d          = '0;
      dead_d          = 1'b1;
      halting_d       = 1'b0;
      gang_parked_d   = 1'b0;
      skip_d          = 1'b0;
      expect_d        = 1'b0;
      decide_d        = 1'b0;
      lsplit_d        = 1'b0;
      lsplit_parked_d = 1'b0;
    end else if (halt_go) begin
      state_d         = CtxNone;
      dead_d          = 1'b1;
      halting_d       = 1'b1;
      gang_parked_d   = 1'b0;
      skip_d          = 1'b0;
      expect_d        = 1'b0;
      decide_d        = 1'b0;
      lsplit_d        = 1'b0;
      lsplit_parked_d = 1'b0;
    end else if (halt_done_i && halting_q) begin
      live_d    = '0;
      halting_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= CtxNone;
      split_q         <= '0;
      pc_q            <= '0;
      mask_q          <= '0;
      linked_q        <= 1'b0;
      stop_valid_q    <= 1'b0;
      stop_pc_q       <= '0;
      epoch_q         <= 1'b0;
      all_wait_q      <= 1'b0;
      live_q          <= '0;
      live_any_q      <= 1'b0;
      dead_q          <= 1'b1;
      halting_q       <= 1'b0;
      merge_en_q      <= 1'b0;
      gang_parked_q   <= 1'b0;
      skip_q          <= 1'b0;
      skip_lead_q     <= 1'b0;
      expect_q        <= 1'b0;
      decide_q        <= 1'b0;
      decide_split_q  <= 1'b0;
      lsplit_q        <= 1'b0;
      lsplit_parked_q <= 1'b0;
    end else begin
      state_q         <= state_d;
      split_q         <= split_d;
      pc_q            <= pc_d;
      mask_q          <= mask_d;
      linked_q        <= linked_d;
      stop_valid_q    <= stop_valid_d;
      stop_pc_q       <= stop_pc_d;
      epoch_q         <= epoch_d;
      all_wait_q      <= all_wait_d;
      live_q          <= live_d;
      live_any_q      <= (live_d != '0);
      dead_q          <= dead_d;
      halting_q       <= halting_d;
      gang_parked_q   <= gang_parked_d;
      skip_q          <= skip_d;
      skip_lead_q     <= skip_lead_d;
      expect_q        <= expect_d;
      decide_q        <= decide_d;
      decide_split_q  <= decide_split_d;
      lsplit_q        <= lsplit_d;
      lsplit_parked_q <= lsplit_parked_d;
      if (init_i) merge_en_q <= init_merge_en_i;
    end
  end

  // A loaded context is stale while its advance is owed
  assign ctx_valid_o = (state_q == CtxReady) && !skip_q && !busy_i;
  assign ctx_split_o = split_q;
  assign ctx_pc_o = pc_q;
  assign ctx_mask_o = mask_q;
  assign ctx_linked_o = linked_q;
  assign ctx_stop_valid_o = stop_valid_q;
  assign ctx_stop_pc_o = stop_pc_q;
  assign live_o = live_q;
  assign live_any_o = live_any_q;
  assign running_o = running;
  assign dead_o = dead_q;
  assign drop_o = kill_i || halt_go;
  assign merge_en_o = merge_en_q;
  assign halting_o = halting_q;
  assign blocked_o = (state_q == CtxWait) && all_wait_q && !busy_i && (live_q != '0) && !halting_q;
  assign gang_parked_o = gang_parked_q && !busy_i;
  assign lead_owed_o = skip_q && skip_lead_q;
  assign park_req_o = park && !init_i && !kill_i && !halt_go;
  assign rejoin_req_o = gang_rejoin_i && running;
  assign lsplit_o = lsplit_q;
  assign lsplit_parked_o = lsplit_parked_q;
  assign lsplit_start_o = decide_go && decide_split && !init_i && !kill_i && !halt_go;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni)
                   (adv_move && !init_i && !kill_i) |-> (state_q == CtxReady))
  else $error("gsc_diverge_warp: advance of a split that is not ready");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   (adv_move && !init_i && !kill_i) |-> (adv_split_i == split_q))
  else $error("gsc_diverge_warp: advance of another split");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   (res_go && !init_i && !kill_i && !halt_i) |-> !skip_q)
  else $error("gsc_diverge_warp: second resolution while an advance is owed");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   (res_go && !init_i && !kill_i && !halt_i)
                   |-> (state_q inside {CtxReady, CtxCtrl} && !busy_i))
  else $error("gsc_diverge_warp: resolution of a warp with no running split");

  // Initialized and not yet loaded by its initialization event
  logic fresh_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= 1'b0;
    end else if (init_i) begin
      fresh_q <= 1'b1;
    end else if (kill_i || halt_go || load_i.valid) begin
      fresh_q <= 1'b0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni)
                   (adv_i && fresh_q && !init_i && !kill_i) |-> adv_skip)
  else $error("gsc_diverge_warp: advance before the initialization event loaded the context");

  assert property (@(posedge clk) disable iff (!rst_ni) adv_skip |-> adv_ctrl_i)
  else $error("gsc_diverge_warp: owed advance without a control instruction");

  assert property (@(posedge clk) disable iff (!rst_ni) load_i.valid |-> !dead_q)
  else $error("gsc_diverge_warp: context loaded for a dead warp");

  assert property (@(posedge clk) disable iff (!rst_ni) decide_take |-> !decide_q)
  else $error("gsc_diverge_warp: load-split decision finds the latch full");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   (decide_take && !init_i && !kill_i)
                   |-> (!lsplit_q && state_q inside {CtxReady, CtxCtrl} && !busy_i))
  else $error("gsc_diverge_warp: load-split decision for a member that does not wait in Ctrl");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   (lsplit_check_i && running && !init_i && !kill_i)
                   |-> (!stop_valid_q && !expect_q && !decide_q && !lsplit_q))
  else $error("gsc_diverge_warp: split-check load with a stop PC or an open decision");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   (lsplit_park && !init_i && !kill_i) |-> (lsplit_q && !lsplit_parked_q))
  else $error("gsc_diverge_warp: load-split park of a member that is not split");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   lsplit_q |-> !stop_valid_q && !gang_parked_q)
  else $error("gsc_diverge_warp: load-split member with a merge or re-join stop");
`endif

endmodule
