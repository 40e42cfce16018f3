// Slice scheduler. We pick greedy-then-oldest over the slice's warp slots,
// and warps that have waited 64 cycles take turns first. A pick waits in the
// issue stage until every member slice has a free collector, and LSU-path
// heads are held while four collectors hold such instructions.
module gsc_sched #(
    parameter gsc_pkg::gsc_cfg_t Cfg   = gsc_pkg::GscFullCfg,
    parameter int unsigned       Slice = 0
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset as their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    output gsc_pkg::issue_t           issue_o,
    input  logic                      coll_free_i,
    input  logic               [ 3:0] ord_held_i,
    output logic                      ord_full_next_o,
    output logic                      stalled_o,
    input  logic                      ord_claim_i,
    input  logic                      backlog_i,
    input  logic                      quiesce_i,
    output gsc_pkg::perf_evt_t        perf_o,
    input  logic               [15:0] watchdog_limit_i,
    output gsc_pkg::err_evt_t         err_o,

    // Decoder side
    input  logic            [gsc_pkg::MaxSlots-1:0] ready_i,
    input  logic            [gsc_pkg::MaxSlots-1:0] gang_ready_i,
    input  logic            [gsc_pkg::MaxSlots-1:0] gang_held_i,
    input  logic                                    gang_held_here_i,
    input  logic                                    gang_held_other_i,
    input  gsc_pkg::issue_t [gsc_pkg::MaxSlots-1:0] head_i,
    input  gsc_pkg::cta_t   [gsc_pkg::MaxSlots-1:0] head_cta_i,
    input  gsc_pkg::issue_t                         gang_i,
    input  logic                                    go_i,
    input  logic                                    take_i,
    input  logic                                    init_valid_i,
    input  gsc_pkg::slot_t                          init_slot_i,
    input  logic            [gsc_pkg::MaxSlots-1:0] kill_slots_i,
    output logic                                    pick_valid_o,
    output gsc_pkg::slot_t                          pick_slot_o,
    output logic                                    coll_free_o,
    output gsc_pkg::issue_t                         stage_o,
    output logic                                    starve_o,
    output logic            [gsc_pkg::MaxSlots-1:0] gang_starve_o
);

  import gsc_pkg::*;

  localparam int unsigned Slots = Cfg.warps_per_slice;
  localparam int unsigned WaitBits = 16;
  localparam int unsigned StarveBits = 7;
  localparam logic [StarveBits-1:0] StarveLimit = StarveBits'(64);
  localparam int unsigned OrdLimit = 4;

  typedef logic [MaxSlots-1:0] slot_vec_t;

  issue_t stage_q;
  issue_t stage_d;
  logic stage_leaving;
  logic stage_killed;

  slot_vec_t older_q[MaxSlots];  // older_q[i][j] set when slot j was placed before slot i
  slot_vec_t slot_used;
  logic [WaitBits-1:0] wait_q[MaxSlots];
  logic [StarveBits-1:0] starve_q[MaxSlots];
  slot_vec_t memory_held;
  slot_vec_t starving;
  slot_vec_t at_limit_q;
  slot_vec_t reported_q;
  slot_vec_t waiting;
  slot_vec_t loaded;

  slot_t last_slot_q;
  slot_t prior_slot_q;
  logic last_valid_q;
  logic prior_valid_q;

  slot_vec_t lone_ready;
  slot_vec_t ordered_head;
  logic ord_throttle;
  slot_vec_t starving_ready;
  slot_vec_t oldest;
  slot_vec_t starve_turn;
  logic starve_any;
  logic pick_offer;
  logic pick_valid;
  slot_t pick_slot;

  // Slots present in this build
  always_comb begin
    for (int i = 0; i < MaxSlots; i++) slot_used[i] = (i < Slots);
  end

  assign coll_free_o = coll_free_i;

  // Issue stage

  // Decode decides the take from the same stage and go_i, so that the gang
  // pick does not wait for this unit.
  assign stage_killed = stage_q.valid && kill_slots_i[stage_q.slot];
  assign stage_leaving = stage_q.valid && go_i && !stage_killed;

  always_comb begin
    issue_o = stage_q;
    issue_o.valid = stage_leaving;
  end

  assign stage_o = stage_q;

  // LSU-path share
  slot_vec_t eligible;
  slot_vec_t held;

  // The next count starts from the collectors' present count, so a release
  // opens the gate a cycle late, to keep the collectors' dispatch off the
  // gate. Decode's claim also arrives a cycle late, to keep it off the pick.
  logic stage_ordered;
  logic pick_ordered;
  logic entering_ordered;
  logic [4:0] ord_base;
  logic ord_throttle_d;
  logic gate_q;
  logic claim_q;

  always_comb begin
    for (int i = 0; i < MaxSlots; i++) begin
      ordered_head[i] = lsu_path(head_i[i].dec.pipe, head_i[i].dec.op);
    end
    stage_ordered = stage_q.valid && lsu_path(stage_q.dec.pipe, stage_q.dec.op);
    if (take_i && gang_i.valid) entering_ordered = lsu_path(gang_i.dec.pipe, gang_i.dec.op);
    else entering_ordered = pick_valid && pick_ordered;
    // Early limit compare
    ord_base = 5'(ord_held_i) + 5'(stage_ordered && !stage_killed);
    ord_throttle_d = ord_base >= 5'(OrdLimit) || (entering_ordered && ord_base == 5'(OrdLimit - 1));
  end

  // Last cycle's heads

  // Decode holds a warp back for a cycle after each pick and each new head,
  // so a ready head is the one it showed in the last cycle. We read the
  // LSU-path flags from that copy to keep decode's buffer flags off the pick.
  slot_vec_t ready_q;
  slot_vec_t ordered_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q   <= '0;
      ordered_q <= '0;
    end else begin
      ready_q   <= eligible;
      ordered_q <= ordered_head;
    end
  end

  // Lone and gang turns
  slot_vec_t lone_claimants;
  logic lone_entering;
  logic gang_entering;
  logic lone_claim_d;
  logic lone_claim_q;
  logic gang_turn_d;
  logic gang_turn_q;

  always_comb begin
    lone_claimants = ready_i & slot_used & ordered_q & starving;
    lone_entering  = pick_valid && pick_ordered;
    gang_entering  = take_i && gang_i.valid && lsu_path(gang_i.dec.pipe, gang_i.dec.op);

    // We close the share to gangs for a cycle when a lone claim comes up as
    // the gang's turn ends, so a second gang cannot follow the first.
    if (lone_claim_q) begin
      lone_claim_d = !lone_entering && lone_claimants != '0;
    end else begin
      lone_claim_d = (!gang_turn_q || gang_entering) && !lone_entering &&
          (lone_claimants & (held | {MaxSlots{gang_entering}})) != '0;
    end

    if (gang_turn_q) gang_turn_d = !gang_entering && ord_claim_i;
    else gang_turn_d = lone_entering && ord_claim_i;
  end

  // Gate and turn flops
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_throttle <= 1'b0;
      gate_q <= 1'b0;
      claim_q <= 1'b0;
      lone_claim_q <= 1'b0;
      gang_turn_q <= 1'b0;
    end else begin
      ord_throttle <= ord_throttle_d;
      gate_q <= ord_throttle_d || (ord_claim_i && !lone_claim_d);
      claim_q <= ord_claim_i && !lone_claim_d;
      lone_claim_q <= lone_claim_d;
      gang_turn_q <= gang_turn_d;
    end
  end

  // Eligible and held heads
  assign eligible = ready_i & slot_used;
  assign held = eligible & ordered_q & {MaxSlots{gate_q}};
  // The lone claim shows the share as full, because decode's gang hold reads
  // only this flag.
  assign ord_full_next_o = ord_throttle_d || lone_claim_d;
  assign lone_ready = eligible & ~held;
  assign starving_ready = lone_ready & starving;

  // Oldest ready warp
  always_comb begin
    for (int i = 0; i < MaxSlots; i++) begin
      oldest[i] = lone_ready[i] && ((lone_ready & older_q[i]) == '0);
    end
  end

  // Starving warp round robin
  gsc_rr_arb #(
      .N(MaxSlots)
  ) u_starve_arb (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .req_i    (starving_ready),
      .advance_i(pick_valid && starving_ready != '0),
      .gnt_o    (starve_turn),
      .valid_o  (starve_any)
  );

  // Lone pick

  // Decode gets the pick before the gang load is known and drops it itself
  // in a cycle with a gang, so the gang pick does not pass through this unit
  // on its way back into decode.
  assign pick_offer = take_i && lone_ready != '0;
  assign pick_valid = pick_offer && !gang_i.valid;

  always_comb begin
    pick_slot = '0;
    if (starve_any) begin
      for (int i = MaxSlots - 1; i >= 0; i--) begin
        if (starve_turn[i]) pick_slot = slot_t'(i);
      end
    end else if (prior_valid_q && lone_ready[prior_slot_q]) begin
      // Greedy goes back to the warp picked two cycles ago, because decode
      // holds a picked warp back for a cycle.
      pick_slot = prior_slot_q;
    end else begin
      for (int i = MaxSlots - 1; i >= 0; i--) begin
        if (oldest[i]) pick_slot = slot_t'(i);
      end
    end
  end

  // We repeat the choice over one-hot vectors to keep the slot encoder off
  // the gate.
  always_comb begin
    if (starve_any) pick_ordered = (starve_turn & ordered_q) != '0;
    else if (prior_valid_q && lone_ready[prior_slot_q]) pick_ordered = ordered_q[prior_slot_q];
    else pick_ordered = (oldest & ordered_q) != '0;
  end

  assign pick_valid_o = pick_offer;
  assign pick_slot_o  = pick_slot;

  // Stage load
  always_comb begin
    stage_d = stage_q;
    if (stage_leaving || stage_killed) stage_d.valid = 1'b0;
    if (take_i && gang_i.valid) begin
      stage_d = gang_i;
    end else if (pick_valid) begin
      stage_d       = head_i[pick_slot];
      stage_d.valid = 1'b1;
      stage_d.slot  = pick_slot;
    end
  end

  // Stage and pick history
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
      last_slot_q <= '0;
      last_valid_q <= 1'b0;
      prior_slot_q <= '0;
      prior_valid_q <= 1'b0;
    end else begin
      stage_q <= stage_d;
      if (pick_valid) begin
        last_slot_q   <= pick_slot;
        last_valid_q  <= 1'b1;
        prior_slot_q  <= last_slot_q;
        prior_valid_q <= last_valid_q;
      end
    end
  end

  // Age order
  slot_vec_t older_d[MaxSlots];

  always_comb begin
    for (int i = 0; i < MaxSlots; i++) begin
      older_d[i] = older_q[i];
      if (init_valid_i) older_d[i] = older_q[i] & ~(slot_vec_t'(1) << init_slot_i);
    end
    if (init_valid_i) older_d[init_slot_i] = ~(slot_vec_t'(1) << init_slot_i);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < MaxSlots; i++) older_q[i] <= (slot_vec_t'(1) << i) - 1'b1;
    end else begin
      older_q <= older_d;
    end
  end

  // Starvation and watchdog counts
  slot_vec_t waiting_base;
  slot_vec_t lone_full;
  slot_vec_t init_clear;
  slot_vec_t wait_clear;
  slot_vec_t wait_still;
  slot_vec_t loaded_q;
  logic [WaitBits-1:0] wait_now[MaxSlots];
  logic [StarveBits-1:0] starve_now[MaxSlots];
  logic [WaitBits-1:0] limit_less_one;

  always_comb begin
    loaded = '0;
    if (take_i && gang_i.valid) loaded[gang_i.slot] = 1'b1;
    else if (pick_valid) loaded[pick_slot] = 1'b1;
    waiting_base = (ready_i | gang_ready_i) & slot_used & ~kill_slots_i;
    waiting = waiting_base & ~loaded;

    // A lone head held by the claim of a gang that a full share holds waits
    // on memory like the gang.
    lone_full = ready_i & ordered_q & {MaxSlots{ord_throttle || (claim_q && gang_held_here_i)}};
    memory_held = (lone_full | gang_held_i) & {MaxSlots{backlog_i}};

    init_clear = '0;
    if (init_valid_i) init_clear[init_slot_i] = 1'b1;
    wait_clear = loaded | init_clear;
    wait_still = memory_held | {MaxSlots{quiesce_i}};
  end

  assign limit_less_one = watchdog_limit_i - WaitBits'(1);

  // The counts as read. A slot loaded in the last cycle reads zero, because
  // the count flops step without the load to keep it off their carry chains.
  always_comb begin
    for (int i = 0; i < MaxSlots; i++) begin
      wait_now[i] = loaded_q[i] ? '0 : wait_q[i];
      starve_now[i] = loaded_q[i] ? '0 : starve_q[i];
    end
  end

  // We compare the thresholds a cycle ahead, against the count before its
  // increment, so starving and at_limit_q can be flops.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < MaxSlots; i++) begin
        wait_q[i] <= '0;
        starve_q[i] <= '0;
      end
      loaded_q <= '0;
      starving <= '0;
      at_limit_q <= '0;
    end else begin
      loaded_q <= loaded;
      for (int i = 0; i < MaxSlots; i++) begin
        if (!waiting_base[i]) starve_q[i] <= '0;
        else if (starve_now[i] != StarveLimit) starve_q[i] <= starve_now[i] + 1'b1;
        else starve_q[i] <= starve_now[i];
        starving[i] <= waiting[i] && starve_now[i] >= StarveLimit - StarveBits'(1);

        if (init_clear[i]) wait_q[i] <= '0;
        else if (waiting_base[i] && !wait_still[i] && wait_now[i] != '1) wait_q[i] <= wait_now[i] + 1'b1;
        else wait_q[i] <= wait_now[i];
        at_limit_q[i] <= 1'b0;
        if (watchdog_limit_i != '0) begin
          at_limit_q[i] <= waiting[i] && !wait_clear[i] && (wait_still[i] ?
              wait_now[i] >= watchdog_limit_i : wait_now[i] >= limit_less_one);
        end
      end
    end
  end

  // Lone claim from flops

  // The claim reads last cycle's readiness, to keep decode's heads off the
  // gang pick. A starving warp was ready then, so only a warp whose
  // readiness fell without an issue (kill, halt, dropped head) claims one
  // cycle too many. Decode masks the gang flags with its own readiness.
  assign starve_o = (starving & ready_q & ~(ordered_q & {MaxSlots{gate_q}})) != '0;
  assign gang_starve_o = starving;

  // Collector stall count
  logic stage_stalled;
  logic [StarveBits-1:0] stall_q;
  logic stalled_q;

  assign stage_stalled = stage_q.valid && !stage_leaving && !stage_killed && !coll_free_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_q   <= '0;
      stalled_q <= 1'b0;
    end else begin
      if (!stage_stalled) stall_q <= '0;
      else if (stall_q != StarveLimit) stall_q <= stall_q + 1'b1;
      stalled_q <= stage_stalled && stall_q >= StarveLimit - StarveBits'(1);
    end
  end

  assign stalled_o = stalled_q;

  // Watchdog report
  slot_vec_t overdue;
  slot_vec_t overdue_below;
  slot_vec_t first_overdue;
  logic first_loaded;
  slot_vec_t other_overdue;
  slot_t first_slot;
  slot_t second_slot;
  logic report;
  slot_t report_slot;
  cta_t report_cta;
  pc_t report_pc;

  always_comb begin
    overdue = waiting_base & ~reported_q & at_limit_q;

    // Lowest overdue by prefix OR
    overdue_below = overdue << 1;
    for (int step = 1; step < MaxSlots; step *= 2) overdue_below = overdue_below | (overdue_below << step);
    first_overdue = overdue & ~overdue_below;
    other_overdue = overdue & ~first_overdue;

    first_slot  = '0;
    second_slot = '0;
    for (int i = MaxSlots - 1; i >= 0; i--) begin
      if (first_overdue[i]) first_slot = slot_t'(i);
      if (other_overdue[i]) second_slot = slot_t'(i);
    end

    first_loaded = (loaded & first_overdue) != '0;
    report = (first_overdue != '0) && (!first_loaded || other_overdue != '0);
    if (first_loaded) begin
      report_slot = second_slot;
      report_cta  = head_cta_i[second_slot];
      report_pc   = head_i[second_slot].pc;
    end else begin
      report_slot = first_slot;
      report_cta  = head_cta_i[first_slot];
      report_pc   = head_i[first_slot].pc;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q <= '0;
      err_o <= '0;
    end else begin
      reported_q <= reported_q & ~wait_clear;
      err_o <= '0;
      if (report) begin
        reported_q[report_slot] <= 1'b1;
        err_o.valid <= 1'b1;
        err_o.irq <= 1'b1;
        err_o.rec.cls <= ErrWatchdog;
        err_o.rec.warp <= warp_id(slice_t'(Slice), report_slot);
        err_o.rec.cta <= report_cta;
        err_o.rec.pc <= report_pc;
      end
    end
  end

  // Performance events
  logic [3:0] lane_count;
  slot_vec_t load_store_head;
  logic stage_waits;
  logic held_any;
  logic held_memory_only;
  logic quiet;
  logic stall_collector;
  logic stall_event;
  logic memstall_event;
  logic hold_event;

  always_comb begin
    lane_count = '0;
    for (int l = 0; l < Lanes; l++) lane_count = lane_count + 4'(stage_q.mask[l]);
    for (int i = 0; i < MaxSlots; i++) begin
      load_store_head[i] = load_store(head_i[i].dec.op);
    end

    stage_waits = stage_q.valid && !go_i && !stage_killed;
    held_any = held != '0 || gang_held_here_i || gang_held_other_i;
    held_memory_only = (held & ~(load_store_head & {MaxSlots{ord_throttle}})) == '0 &&
        !gang_held_other_i;
    quiet = !stage_leaving && !stage_q.valid && lone_ready == '0 && !gang_i.valid;

    stall_collector = !stage_leaving && (stage_waits || (!coll_free_i &&
        (eligible != '0 || gang_i.valid || gang_held_here_i || gang_held_other_i)));
    memstall_event = !stall_collector && quiet && held_any && held_memory_only && backlog_i;
    stall_event = stall_collector || (quiet && held_any && !memstall_event);
    hold_event = stage_leaving && held_any;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_o <= '0;
    end else begin
      perf_o.issue <= stage_leaving;
      perf_o.lanes <= stage_leaving ? lane_count : '0;
      perf_o.gang <= stage_leaving && ($countones(
          stage_q.group
      ) > 1) && (stage_q.group & smask_t'((1 << Slice) - 1)) == '0;
      perf_o.stall <= stall_event;
      perf_o.memstall <= memstall_event;
      perf_o.hold <= hold_event;
    end
  end

  // Checks
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) issue_o.valid |-> coll_free_i)
  else $error("gsc_sched: issue without a free collector");
  assert property (@(posedge clk) disable iff (!rst_ni) issue_o.valid |-> issue_o.group[Slice])
  else $error("gsc_sched: issue group misses its own slice");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   stage_q.valid && !stage_leaving && !stage_killed |=> stage_q.valid && $stable(
      stage_q.slot
  ))
  else $error("gsc_sched: held issue changed");
  assert property (@(posedge clk) disable iff (!rst_ni) gang_i.valid |-> take_i)
  else $error("gsc_sched: gang handed to a busy slice");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   take_i == (!quiesce_i && (!stage_q.valid || go_i)))
  else $error("gsc_sched: take out of step with the stage");
  assert property (@(posedge clk) disable iff (!rst_ni) pick_valid |-> ready_i[pick_slot])
  else $error("gsc_sched: pick of a slot that is not ready");
  assert property (@(posedge clk) disable iff (!rst_ni) quiesce_i |-> !pick_valid && !gang_i.valid)
  else $error("gsc_sched: new issue under quiesce");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   $onehot0({stall_event, memstall_event, hold_event}))
  else $error("gsc_sched: two performance events in one cycle");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   (stall_event || memstall_event) |-> !stage_leaving)
  else $error("gsc_sched: stall counted in an issue cycle");
  assert property (@(posedge clk) disable iff (!rst_ni) hold_event |-> stage_leaving)
  else $error("gsc_sched: hold counted without an issue");
  assert property (@(posedge clk) disable iff (!rst_ni) gate_q == (ord_throttle || claim_q))
  else $error("gsc_sched: share gate out of step");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   ord_throttle && loaded != '0 |-> !lsu_path(stage_d.dec.pipe, stage_d.dec.op))
  else $error("gsc_sched: LSU-path instruction issued with the share full");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   5'(ord_held_i) + 5'(stage_ordered) <= 5'(OrdLimit))
  else $error("gsc_sched: LSU-path share exceeded");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   pick_valid |-> pick_ordered == ordered_head[pick_slot])
  else $error("gsc_sched: pick's LSU-path flag out of step");
  assert property (@(posedge clk) disable iff (!rst_ni) lone_claim_q |-> !gang_entering)
  else $error("gsc_sched: gang LSU-path instruction entered under a lone claim");
  assert property (@(posedge clk) disable iff (!rst_ni) !(lone_claim_q && gang_turn_q))
  else $error("gsc_sched: lone claim during a gang's turn");
  assert property (@(posedge clk) disable iff (!rst_ni) stalled_q |-> $past(stage_stalled))
  else $error("gsc_sched: slice stalled without a stage waiting for a collector");
  assert property (@(posedge clk) disable iff (!rst_ni) starving_ready != '0 |-> starve_o)
  else $error("gsc_sched: starving ready warp without a lone claim");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   starve_o && starving_ready == '0 |-> (starving & ready_q & ~eligible) != '0)
  else $error("gsc_sched: lone claim without a starving warp that lost its readiness");
  assert property (@(posedge clk) disable iff (!rst_ni) pick_offer |-> eligible[pick_slot])
  else $error("gsc_sched: offered pick of a slot that is not ready");
  assert property (@(posedge clk) disable iff (!rst_ni) (eligible & (ordered_q ^ ordered_head)) == '0)
  else $error("gsc_sched: ready head changed since the last cycle");
`endif

endmodule
