// Top level of the Greta-SC shader core. CTA dispatch, fetch, decode and the
// slice schedulers issue into the collectors, register files and pipes of each
// slice. Memory, shuffle, barrier, branch and exit instructions leave the
// collectors on the ordered path to the LSU and the divergence unit. RAS holds
// everything else in the local reset, which it sequences after draining AXI.
module gsc_core
  import gsc_pkg::*;
#(
    parameter gsc_cfg_t Cfg = GscFullCfg,
    parameter type axi_req_t = gsc_pkg::axi_req_t,
    parameter type axi_rsp_t = gsc_pkg::axi_rsp_t,
    parameter type apb_req_t = gsc_pkg::apb_req_t,
    parameter type apb_rsp_t = gsc_pkg::apb_rsp_t
) (
    input  logic      clk,
    // Assertions disable on rst_ni, which the lint counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      cta_valid_i,
    output logic      cta_ready_o,
    input  cta_desc_t cta_desc_i,
    output logic      done_valid_o,
    input  logic      done_ready_i,
    output done_t     done_o,
    output axi_req_t  axi_req_o,
    input  axi_rsp_t  axi_rsp_i,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output logic      irq_o
);

  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned NumErrSources = 8 + FetchErrSources + 2 * MaxSlices + NumBanks * MaxSlices +
      AxiChannels;

  // Reset signals
  logic ras_rst_n;
  logic core_rst_request_n;
  logic core_rst_n;

  // Control from RAS
  policy_t policy;
  logic quiesce;
  logic abort;
  logic abort_done;
  logic [15:0] watchdog_limit;
  logic [4:0] resident;
  logic core_idle;

  // Placement and CTA state
  warp_init_t warp_init;
  cta_info_t [MaxCtas-1:0] cta_info;
  rf_clear_t [MaxSlices-1:0] rf_clear;
  logic [MaxSlices-1:0] rf_clear_done;
  smem_clear_t smem_clear;
  logic smem_clear_done;
  logic inv_req;
  logic icache_inv_done;
  logic l1_inv_done;
  logic inv_done;
  kill_t kill;
  kill_t kill_next;
  slot_vec_t [MaxSlices-1:0] coll_busy_slots;
  slot_vec_t [MaxSlices-1:0] rf_busy_slots;
  kill_t bar_release;
  bar_arrive_t bar_arrive;
  logic [MaxCtas-1:0] kill_req;
  cta_vec_t cta_dead;
  kill_t cta_freed;
  warp_vec_t slot_busy;
  warp_vec_t event_busy;

  // Front end
  fetch_ctx_t [MaxWarps-1:0] fetch_ctx;
  warp_vec_t ibuf_empty;
  fetch_pkt_t fetch_pkt;
  fetch_pkt_t fetch_pkt_odd;
  fetch_adv_t fetch_adv;
  ifill_req_t fill_req;
  logic fill_ready;
  ifill_rsp_t fill_rsp;
  logic ifetch_busy;
  warp_vec_t warp_busy;
  warp_vec_t warp_live;
  warp_vec_t warp_blocked;
  warp_vec_t mem_pass;
  fault_t [1:0] fault;
  exit_evt_t [MaxSlices-1:0] exit_evt;
  warp_vec_t gang_joined;
  warp_vec_t gang_hold;
  gang_e [MaxWarps-1:0] gang_width;
  br_res_t [MaxSlices-1:0] br_res;
  lsplit_res_t lsplit_res;

  // Decode to the slice schedulers
  logic [MaxSlices-1:0][MaxSlots-1:0] sched_ready;
  logic [MaxSlices-1:0][MaxSlots-1:0] sched_gang_ready;
  issue_t [MaxSlices-1:0][MaxSlots-1:0] sched_head;
  cta_t [MaxSlices-1:0][MaxSlots-1:0] sched_head_cta;
  issue_t [MaxSlices-1:0] sched_gang;
  logic [MaxSlices-1:0] sched_go;
  logic [MaxSlices-1:0] sched_init_valid;
  slot_t sched_init_slot;
  logic [MaxSlices-1:0][MaxSlots-1:0] sched_kill_slots;
  logic [MaxSlices-1:0] sched_pick_valid;
  slot_t [MaxSlices-1:0] sched_pick_slot;
  logic [MaxSlices-1:0] sched_take;
  logic [MaxSlices-1:0] sched_coll_free;
  issue_t [MaxSlices-1:0] sched_stage;
  logic [MaxSlices-1:0] sched_starve;
  logic [MaxSlices-1:0][MaxSlots-1:0] sched_gang_starve;
  logic [MaxSlices-1:0] sched_ord_full_next;
  logic [MaxSlices-1:0] sched_stalled;
  logic [MaxSlices-1:0] sched_ord_claim;
  logic [MaxSlices-1:0][MaxSlots-1:0] sched_gang_held;
  logic [MaxSlices-1:0] sched_gang_held_here;
  logic [MaxSlices-1:0] sched_gang_held_other;
  logic lsu_backlog;

  // Slice signals
  issue_t [MaxSlices-1:0] issue;
  logic [MaxSlices-1:0] coll_free;
  coll_src_t [MaxSlices-1:0][7:0] coll_src;
  sb_clear_t [MaxSlices-1:0][NumBanks-1:0] sb_clear;
  // Testbench observation point, read by hierarchical name only
  /* verilator lint_off UNUSEDSIGNAL */
  wb_t [MaxSlices-1:0][NumBanks-1:0] rf_wr_obs;
  /* verilator lint_on UNUSEDSIGNAL */
  perf_evt_t [MaxSlices-1:0] perf;
  ord_req_t [MaxSlices-1:0] ord_req;
  ord_gnt_t ord_gnt;
  ord_lane_t [MaxSlices-1:0] ord_lane;
  ord_group_t ord_group;
  logic lsu_ready;
  logic [MaxSlices-1:0] event_credit;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the credit assertions only
  logic [MaxSlices-1:0][2:0] event_entries;
  /* verilator lint_on UNUSEDSIGNAL */
  wb_t [MaxSlices-1:0] lsu_wb;
  logic [MaxSlices-1:0] lsu_wb_ready;
  logic [MaxSlices-1:0] coll_busy;
  slot_vec_t [MaxSlices-1:0] exec_busy_slots;
  logic [MaxCtas-1:0] lsu_cta_busy;
  logic [MaxCtas-1:0] lsu_kill_req;
  logic lsu_idle;

  // Error sources
  err_evt_t [NumErrSources-1:0] err;
  err_evt_t cta_err;
  fetch_err_t fetch_err;
  err_evt_t [MaxSlices-1:0] diverge_err;
  err_evt_t gang_err;
  err_evt_t lsu_err;
  err_evt_t lsu_line_err;
  err_evt_t lsu_target_err;
  err_evt_t lsu_wdata_err;
  err_evt_t lsu_kill_err;
  err_evt_t [1:0] fault_err;
  err_evt_t [MaxSlices-1:0] sched_err;
  collector_err_t [MaxSlices-1:0] coll_err;
  axi_stall_t axi_stall_err;
  logic [MaxSlices-1:0][MaxCtas-1:0] coll_kill_req;
  logic [MaxCtas-1:0] diverge_kill_req;
  logic [MaxCtas-1:0] gang_kill_req;

  // RAS and the local reset
  gsc_rst_sync u_ras_rst_sync (
      .clk,
      .rst_ni(rst_ni),
      .rst_no(ras_rst_n)
  );

  gsc_ras #(
      .Cfg(Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .NumErrSources(NumErrSources)
  ) u_ras (
      .clk,
      .rst_ni          (ras_rst_n),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .irq_o           (irq_o),
      .policy_o        (policy),
      .quiesce_o       (quiesce),
      .core_idle_i     (core_idle),
      .abort_o         (abort),
      .abort_done_i    (abort_done),
      .core_rst_no     (core_rst_request_n),
      .err_i           (err),
      .perf_i          (perf),
      .perf_lsplit_i   (lsplit_res.valid && lsplit_res.split),
      .watchdog_limit_o(watchdog_limit),
      .resident_i      (resident)
  );

  // The request is synchronous to clk, but we still pass it through a reset
  // sync, which keeps release glitch-free and lets rst_ni assert it at once.
  gsc_rst_sync u_core_rst_sync (
      .clk,
      .rst_ni(rst_ni & core_rst_request_n),
      .rst_no(core_rst_n)
  );

  // Core idle
  //
  // Decode's busy flags are registered from its scoreboard and waits, so they
  // show a change a cycle after the other units' outputs. We therefore ask for
  // idle in two cycles here, and RAS asks for this bit in two cycles again, so
  // a hand-off that no busy output shows for two cycles cannot end a quiesce.
  logic idle_now;
  logic idle_q;

  assign idle_now = lsu_idle & ~ifetch_busy & ~(|coll_busy) & (warp_busy == '0) &
      (slot_busy == '0) & (event_busy == '0);

  always_ff @(posedge clk or negedge ras_rst_n) begin
    if (!ras_rst_n) idle_q <= 1'b0;
    else idle_q <= idle_now;
  end

  assign core_idle = idle_now & idle_q;

  // CTA dispatch and barriers

  // Kill requests
  always_comb begin
    kill_req = diverge_kill_req | gang_kill_req | lsu_kill_req;
    for (int slice = 0; slice < NumSlices; slice++) kill_req = kill_req | coll_kill_req[slice];
  end

  // Each cache may answer at its own time, so we hold each answer until the
  // request drops.
  logic icache_inv_seen;
  logic l1_inv_seen;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      icache_inv_seen <= 1'b0;
      l1_inv_seen <= 1'b0;
    end else if (!inv_req) begin
      icache_inv_seen <= 1'b0;
      l1_inv_seen <= 1'b0;
    end else begin
      icache_inv_seen <= icache_inv_seen | icache_inv_done;
      l1_inv_seen <= l1_inv_seen | l1_inv_done;
    end
  end

  assign inv_done   = inv_req & (icache_inv_seen | icache_inv_done) & (l1_inv_seen | l1_inv_done);

  // Every source of slot presence is registered in its unit, so a hand-off
  // between two units can leave one cycle uncovered. The CTA unit's two-sample
  // drain rule spans that cycle.
  always_comb begin
    for (int slice = 0; slice < MaxSlices; slice++) begin
      slot_busy[slice*MaxSlots+:MaxSlots] = coll_busy_slots[slice] | rf_busy_slots[slice]
          | exec_busy_slots[slice];
    end
  end

  gsc_cta #(
      .Cfg(Cfg)
  ) u_cta (
      .clk,
      .rst_ni           (core_rst_n),
      .cta_valid_i      (cta_valid_i),
      .cta_ready_o      (cta_ready_o),
      .cta_desc_i       (cta_desc_i),
      .done_valid_o     (done_valid_o),
      .done_ready_i     (done_ready_i),
      .done_o           (done_o),
      .policy_i         (policy),
      .quiesce_i        (quiesce),
      .abort_i          (abort),
      .abort_done_o     (abort_done),
      .warp_init_o      (warp_init),
      .cta_info_o       (cta_info),
      .rf_clear_o       (rf_clear),
      .rf_clear_done_i  (rf_clear_done),
      .smem_clear_o     (smem_clear),
      .smem_clear_done_i(smem_clear_done),
      .inv_req_o        (inv_req),
      .inv_done_i       (inv_done),
      .bar_arrive_i     (bar_arrive),
      .bar_release_o    (bar_release),
      .exit_i           (exit_evt),
      .fault_i          (fault),
      .kill_req_i       (kill_req),
      .kill_err_i       ({coll_err, lsu_kill_err, gang_err, diverge_err}),
      .kill_o           (kill),
      .kill_next_o      (kill_next),
      .cta_dead_o       (cta_dead),
      .cta_freed_o      (cta_freed),
      .warp_live_i      (warp_live),
      .warp_blocked_i   (warp_blocked),
      .slot_busy_i      (slot_busy),
      .event_busy_i     (event_busy),
      .lsu_busy_i       (lsu_cta_busy),
      .err_o            (cta_err),
      .resident_o       (resident)
  );

  // Fetch, decode and divergence
  gsc_ifetch #(
      .Cfg(Cfg)
  ) u_ifetch (
      .clk,
      .rst_ni      (core_rst_n),
      .ctx_i       (fetch_ctx),
      .ibuf_empty_i(ibuf_empty),
      .fetch_o     (fetch_pkt),
      .fetch_odd_o (fetch_pkt_odd),
      .quiesce_i   (quiesce),
      .kill_i      (kill),
      .warp_init_i (warp_init),
      .inv_req_i   (inv_req),
      .inv_done_o  (icache_inv_done),
      .fill_req_o  (fill_req),
      .fill_ready_i(fill_ready),
      .fill_rsp_i  (fill_rsp),
      .err_o       (fetch_err),
      .busy_o      (ifetch_busy)
  );

  gsc_decode #(
      .Cfg(Cfg)
  ) u_decode (
      .clk,
      .rst_ni             (core_rst_n),
      .fetch_i            (fetch_pkt),
      .fetch_odd_i        (fetch_pkt_odd),
      .ibuf_empty_o       (ibuf_empty),
      .adv_o              (fetch_adv),
      .warp_init_i        (warp_init),
      .kill_i             (kill),
      .kill_next_i        (kill_next),
      .cta_dead_i         (cta_dead),
      .cta_freed_i        (cta_freed),
      .sb_clear_i         (sb_clear),
      .coll_src_i         (coll_src),
      .mem_pass_i         (mem_pass),
      .quiesce_i          (quiesce),
      .lsu_fault_i        (fault[1]),
      .ord_gnt_i          (ord_gnt),
      .fault_o            (fault[0]),
      .warp_busy_o        (warp_busy),
      .sched_ready_o      (sched_ready),
      .sched_gang_ready_o (sched_gang_ready),
      .sched_head_o       (sched_head),
      .sched_head_cta_o   (sched_head_cta),
      .sched_gang_o       (sched_gang),
      .sched_go_o         (sched_go),
      .sched_take_o       (sched_take),
      .sched_init_valid_o (sched_init_valid),
      .sched_init_slot_o  (sched_init_slot),
      .sched_kill_slots_o (sched_kill_slots),
      .sched_pick_valid_i (sched_pick_valid),
      .sched_pick_slot_i  (sched_pick_slot),
      .sched_coll_free_i  (sched_coll_free),
      .sched_stage_i      (sched_stage),
      .sched_starve_i     (sched_starve),
      .sched_gang_starve_i(sched_gang_starve),
      .sched_ord_full_next_i(sched_ord_full_next),
      .sched_stalled_i(sched_stalled),
      .sched_ord_claim_o  (sched_ord_claim),
      .sched_gang_held_o  (sched_gang_held),
      .sched_gang_held_here_o(sched_gang_held_here),
      .sched_gang_held_other_o(sched_gang_held_other)
  );

  gsc_diverge #(
      .Cfg(Cfg)
  ) u_diverge (
      .clk,
      .rst_ni        (core_rst_n),
      .warp_init_i   (warp_init),
      .kill_i        (kill),
      .adv_i         (fetch_adv),
      .ord_i         (ord_group),
      .bar_release_i (bar_release),
      .fault_i       (fault),
      .ctx_o         (fetch_ctx),
      .exit_o        (exit_evt),
      .warp_live_o   (warp_live),
      .warp_blocked_o(warp_blocked),
      .err_o         (diverge_err),
      .kill_req_o    (diverge_kill_req),
      .event_busy_o  (event_busy),
      .event_credit_o(event_credit),
      .event_entries_o(event_entries),
      .gang_joined_i (gang_joined),
      .gang_hold_i   (gang_hold),
      .gang_width_i  (gang_width),
      .br_res_o      (br_res),
      .ibuf_empty_i  (ibuf_empty),
      .warp_busy_i   (warp_busy),
      .lsplit_i      (lsplit_res)
  );

  gsc_gang #(
      .Cfg(Cfg)
  ) u_gang (
      .clk,
      .rst_ni       (core_rst_n),
      .warp_init_i  (warp_init),
      .kill_i       (kill),
      .cta_dead_i   (cta_dead),
      .ord_req_i    (ord_req),
      .lsu_ready_i  (lsu_ready),
      .event_credit_i(event_credit),
      .ord_gnt_o    (ord_gnt),
      .ord_i        (ord_group),
      .err_o        (gang_err),
      .kill_req_o   (gang_kill_req),
      .warp_live_i  (warp_live),
      .br_res_i     (br_res),
      .gang_joined_o(gang_joined),
      .gang_hold_o  (gang_hold),
      .gang_width_o (gang_width)
  );

  // Slice instances
  for (genvar slice = 0; slice < MaxSlices; slice++) begin : g_slice
    if (slice < NumSlices) begin : g_built
      ex_req_t int_req;
      ex_req_t fma_req;
      ex_req_t sfu_req;
      logic sfu_ready;
      gsc_rf_pkg::rf_cmd_t [NumBanks-1:0] rf_cmd;
      row_t [MaxSlots-1:0] row_base;
      gsc_rf_pkg::code_row_t [NumBanks-1:0] rf_rd_data;
      logic [NumBanks-1:0][gsc_rf_pkg::WqCountBits-1:0] wq_count;
      logic [NumBanks-1:0] wq_head_partial;
      logic [NumBanks-1:0] wq_credit;
      wb_t int_wb;
      wb_t fma_wb;
      wb_t sfu_wb;
      logic [3:0] ord_held;

      gsc_sched #(
          .Cfg  (Cfg),
          .Slice(slice)
      ) u_sched (
          .clk,
          .rst_ni          (core_rst_n),
          .issue_o         (issue[slice]),
          .coll_free_i     (coll_free[slice]),
          .ord_held_i      (ord_held),
          .ord_full_next_o (sched_ord_full_next[slice]),
          .stalled_o       (sched_stalled[slice]),
          .ord_claim_i     (sched_ord_claim[slice]),
          .backlog_i       (lsu_backlog),
          .quiesce_i       (quiesce),
          .perf_o          (perf[slice]),
          .watchdog_limit_i(watchdog_limit),
          .err_o           (sched_err[slice]),
          .ready_i         (sched_ready[slice]),
          .gang_ready_i    (sched_gang_ready[slice]),
          .gang_held_i     (sched_gang_held[slice]),
          .gang_held_here_i(sched_gang_held_here[slice]),
          .gang_held_other_i(sched_gang_held_other[slice]),
          .head_i          (sched_head[slice]),
          .head_cta_i      (sched_head_cta[slice]),
          .gang_i          (sched_gang[slice]),
          .go_i            (sched_go[slice]),
          .take_i          (sched_take[slice]),
          .init_valid_i    (sched_init_valid[slice]),
          .init_slot_i     (sched_init_slot),
          .kill_slots_i    (sched_kill_slots[slice]),
          .pick_valid_o    (sched_pick_valid[slice]),
          .pick_slot_o     (sched_pick_slot[slice]),
          .coll_free_o     (sched_coll_free[slice]),
          .stage_o         (sched_stage[slice]),
          .starve_o        (sched_starve[slice]),
          .gang_starve_o   (sched_gang_starve[slice])
      );

      gsc_collector #(
          .Cfg  (Cfg),
          .Slice(slice)
      ) u_collector (
          .clk,
          .rst_ni           (core_rst_n),
          .issue_i          (issue[slice]),
          .coll_free_o      (coll_free[slice]),
          .coll_src_o       (coll_src[slice]),
          .warp_init_i      (warp_init),
          .cta_info_i       (cta_info),
          .kill_i           (kill),
          .cta_dead_i       (cta_dead),
          .busy_slots_o     (coll_busy_slots[slice]),
          .ord_held_o       (ord_held),
          .ord_req_o        (ord_req[slice]),
          .ord_gnt_i        (ord_gnt),
          .ord_lane_o       (ord_lane[slice]),
          .int_o            (int_req),
          .fma_o            (fma_req),
          .sfu_o            (sfu_req),
          .sfu_ready_i      (sfu_ready),
          .err_o            (coll_err[slice]),
          .kill_req_o       (coll_kill_req[slice]),
          .busy_o           (coll_busy[slice]),
          .rf_cmd_o         (rf_cmd),
          .row_base_o       (row_base),
          .rd_data_i        (rf_rd_data),
          .wq_count_i       (wq_count),
          .wq_head_partial_i(wq_head_partial),
          .wq_credit_i      (wq_credit)
      );

      gsc_regfile #(
          .Cfg  (Cfg),
          .Slice(slice)
      ) u_regfile (
          .clk,
          .rst_ni           (core_rst_n),
          .int_wb_i         (int_wb),
          .fma_wb_i         (fma_wb),
          .sfu_wb_i         (sfu_wb),
          .lsu_wb_i         (lsu_wb[slice]),
          .lsu_wb_ready_o   (lsu_wb_ready[slice]),
          .rf_clear_i       (rf_clear[slice]),
          .rf_clear_done_o  (rf_clear_done[slice]),
          .cta_dead_i       (cta_dead),
          .warp_init_i      (warp_init),
          .busy_slots_o     (rf_busy_slots[slice]),
          .sb_clear_o       (sb_clear[slice]),
          .wr_obs_o         (rf_wr_obs[slice]),
          .rf_cmd_i         (rf_cmd),
          .row_base_i       (row_base),
          .rd_data_o        (rf_rd_data),
          .wq_count_o       (wq_count),
          .wq_head_partial_o(wq_head_partial),
          .wq_credit_o      (wq_credit)
      );

      gsc_exec #(
          .Cfg  (Cfg),
          .Slice(slice)
      ) u_exec (
          .clk,
          .rst_ni      (core_rst_n),
          .int_i       (int_req),
          .fma_i       (fma_req),
          .sfu_i       (sfu_req),
          .sfu_ready_o (sfu_ready),
          .int_wb_o    (int_wb),
          .fma_wb_o    (fma_wb),
          .sfu_wb_o    (sfu_wb),
          .busy_slots_o(exec_busy_slots[slice])
      );
    end else begin : g_absent
      // Outputs of an absent slice
      assign issue[slice] = '0;
      assign coll_free[slice] = 1'b0;
      assign coll_src[slice] = '0;
      assign ord_req[slice] = '0;
      assign ord_lane[slice] = '0;
      assign perf[slice] = '0;
      assign sb_clear[slice] = '0;
      assign rf_wr_obs[slice] = '0;
      assign lsu_wb_ready[slice] = 1'b1;
      assign rf_clear_done[slice] = 1'b0;
      assign coll_busy[slice] = 1'b0;
      assign coll_busy_slots[slice] = '0;
      assign rf_busy_slots[slice] = '0;
      assign exec_busy_slots[slice] = '0;
      assign coll_kill_req[slice] = '0;
      assign sched_err[slice] = '0;
      assign coll_err[slice] = '0;
      assign sched_pick_valid[slice] = 1'b0;
      assign sched_pick_slot[slice] = '0;
      assign sched_coll_free[slice] = 1'b0;
      assign sched_stage[slice] = '0;
      assign sched_starve[slice] = 1'b0;
      assign sched_gang_starve[slice] = '0;
      assign sched_ord_full_next[slice] = 1'b0;
      assign sched_stalled[slice] = 1'b0;

      // Signals towards a slice that this build leaves out
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_slice;
      /* verilator lint_on UNUSEDSIGNAL */
      assign unused_slice = ^{
        issue[slice],
        coll_free[slice],
        lsu_wb[slice],
        rf_clear[slice],
        sched_gang[slice],
        sched_gang_ready[slice],
        sched_go[slice],
        sched_take[slice],
        sched_head[slice],
        sched_head_cta[slice],
        sched_init_valid[slice],
        sched_kill_slots[slice],
        sched_ord_claim[slice],
        sched_gang_held[slice],
        sched_gang_held_here[slice],
        sched_gang_held_other[slice],
        sched_ready[slice]
      };
    end
  end

  // Ordered path and load-store unit

  // Member collectors present their lanes in the cycle after the grant.
  ord_gnt_t ord_gnt_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) ord_gnt_q <= '0;
    else ord_gnt_q <= ord_gnt;
  end

  // Ordered group assembly
  always_comb begin
    ord_group = '0;
    ord_group.valid = ord_gnt_q.valid;
    ord_group.credit = ord_gnt_q.credit;
    ord_group.slot = ord_gnt_q.slot;
    ord_group.group = ord_gnt_q.group;
    for (int slice = 0; slice < MaxSlices; slice++) begin
      if (ord_gnt_q.group[slice]) ord_group.lane[slice] = ord_lane[slice];
    end
  end

  gsc_lsu #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_lsu (
      .clk,
      .rst_ni           (core_rst_n),
      .ord_i            (ord_group),
      .ready_o          (lsu_ready),
      .backlog_o        (lsu_backlog),
      .cta_info_i       (cta_info),
      .kill_i           (kill),
      .wb_o             (lsu_wb),
      .wb_ready_i       (lsu_wb_ready),
      .mem_pass_o       (mem_pass),
      .lsplit_o         (lsplit_res),
      .bar_arrive_o     (bar_arrive),
      .fault_o          (fault[1]),
      .smem_clear_i     (smem_clear),
      .smem_clear_done_o(smem_clear_done),
      .inv_req_i        (inv_req),
      .inv_done_o       (l1_inv_done),
      .fill_req_i       (fill_req),
      .fill_ready_o     (fill_ready),
      .fill_rsp_o       (fill_rsp),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i),
      .cta_busy_o       (lsu_cta_busy),
      .kill_req_o       (lsu_kill_req),
      .err_o            (lsu_err),
      .line_err_o       (lsu_line_err),
      .target_err_o     (lsu_target_err),
      .wdata_err_o      (lsu_wdata_err),
      .kill_err_o       (lsu_kill_err),
      .watchdog_limit_i (watchdog_limit),
      .stall_err_o      (axi_stall_err),
      .idle_o           (lsu_idle)
  );

  // Fault records
  assign fault_err[0] = '{valid: fault[0].valid, irq: 1'b1, rec: fault[0].rec};
  assign fault_err[1] = '{valid: fault[1].valid, irq: 1'b1, rec: fault[1].rec};

  // Error sources to RAS
  assign err = {
    axi_stall_err,
    coll_err,
    sched_err,
    fault_err,
    lsu_wdata_err,
    lsu_target_err,
    lsu_line_err,
    lsu_err,
    gang_err,
    diverge_err,
    fetch_err,
    cta_err
  };

`ifndef SYNTHESIS
  // Ordered group members
  assert property (@(posedge clk) disable iff (!rst_ni) ord_group.valid |-> ord_group.group != '0)
  else $error("gsc_core: ordered group without members");

  // Event credits conserved per slice
  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_credit_check
    logic [3:0] credits_held;

    assign credits_held = 4'(u_gang.u_arb.event_credit_q[slice]) +
        4'(ord_gnt.valid && ord_gnt.credit && ord_gnt.group[slice]) +
        4'(ord_group.valid && ord_group.credit && ord_group.group[slice]) +
        4'(event_entries[slice]);

    assert property (@(posedge clk) disable iff (!core_rst_n) credits_held == 4'd4)
    else $error("gsc_core: slice %0d event credits lost or duplicated", slice);
    assert property (@(posedge clk) disable iff (!core_rst_n)
                     core_idle |-> u_gang.u_arb.event_credit_q[slice] == 3'd4)
    else $error("gsc_core: idle with event credits of slice %0d out", slice);
  end

  // Nothing in flight when idle
  //
  // An instruction is in flight from its pick until it is written back or
  // retired: in a scheduler's stage, a collector or a pipe, with a pending
  // write or memory wait of a warp that has not halted, on the ordered path, in
  // a write queue, in the LSU, or as a table event.
  logic [MaxSlices-1:0] stage_full;
  logic [MaxSlices-1:0] collector_full;
  warp_vec_t warp_pending;
  logic in_flight;

  always_comb begin
    for (int slice = 0; slice < MaxSlices; slice++) begin
      stage_full[slice] = sched_stage[slice].valid;
      collector_full[slice] = 1'b0;
      for (int coll = 0; coll < 8; coll++) begin
        if (coll_src[slice][coll].busy) collector_full[slice] = 1'b1;
      end
    end
    for (int warp = 0; warp < MaxWarps; warp++) begin
      warp_pending[warp] = !u_decode.halted_q[warp] &&
          (u_decode.sb_q[warp] != '0 || u_decode.memwait_q[warp]);
    end
    in_flight = stage_full != '0 || collector_full != '0 || warp_pending != '0 ||
        exec_busy_slots != '0 || rf_busy_slots != '0 || coll_busy_slots != '0 ||
        ord_gnt.valid || ord_gnt_q.valid || lsu_cta_busy != '0 || event_busy != '0;
  end

  assert property (@(posedge clk) disable iff (!core_rst_n) core_idle |-> !in_flight)
  else $error("gsc_core: idle reported with an instruction in flight");

  // AXI quiet in local reset
  assert property (@(posedge clk) disable iff (!rst_ni)
                   !(axi_req_o.ar_valid || axi_req_o.aw_valid) || core_rst_n)
  else $error("gsc_core: AXI request while the core is in local reset");

  // Ports closed around reset
  assert property (@(posedge clk) disable iff (!rst_ni) !core_rst_n || !$past(
      core_rst_n
  ) |-> !cta_ready_o && !done_valid_o)
  else $error("gsc_core: launch or completion port open in reset");
  assert property (@(posedge clk) disable iff (!rst_ni) !core_rst_n || !$past(
      core_rst_n
  ) |-> !axi_req_o.ar_valid && !axi_req_o.aw_valid && !axi_req_o.w_valid && !axi_req_o.r_ready &&
      !axi_req_o.b_ready)
  else $error("gsc_core: AXI valid or ready in reset");
  assert property (@(posedge clk) disable iff (!rst_ni) !core_rst_n && $past(
      ras_rst_n
  ) && apb_req_i.psel && apb_req_i.penable |-> apb_rsp_o.pready)
  else $error("gsc_core: APB stalled during the local reset");
`endif

endmodule
