// CTA dispatch for the shader core. We stage one descriptor, check that it
// could fit in an empty core, and hand it to the placement engine. Every CTA
// slot then goes through prep, run and drain and ends with exactly one
// completion report, whether it finished, faulted, was killed or was aborted.
module gsc_cta
  import gsc_pkg::*;
#(
    parameter gsc_cfg_t Cfg = GscFullCfg
) (
    input  logic                        clk,
    input  logic                        rst_ni,
    input  logic                        cta_valid_i,
    output logic                        cta_ready_o,
    input  cta_desc_t                   cta_desc_i,
    output logic                        done_valid_o,
    input  logic                        done_ready_i,
    output done_t                       done_o,
    input  policy_t                     policy_i,
    input  logic                        quiesce_i,
    input  logic                        abort_i,
    output logic                        abort_done_o,
    output warp_init_t                  warp_init_o,
    output cta_info_t   [  MaxCtas-1:0] cta_info_o,
    output rf_clear_t   [MaxSlices-1:0] rf_clear_o,
    input  logic        [MaxSlices-1:0] rf_clear_done_i,
    output smem_clear_t                 smem_clear_o,
    input  logic                        smem_clear_done_i,
    output logic                        inv_req_o,
    input  logic                        inv_done_i,
    input  bar_arrive_t                 bar_arrive_i,
    output kill_t                       bar_release_o,
    input  exit_evt_t   [MaxSlices-1:0] exit_i,
    input  fault_t      [          1:0] fault_i,
    input  logic        [  MaxCtas-1:0] kill_req_i,
    input  kill_err_t                   kill_err_i,
    output kill_t                       kill_o,
    output kill_t                       kill_next_o,
    output cta_vec_t                    cta_dead_o,
    output kill_t                       cta_freed_o,
    input  warp_vec_t                   warp_live_i,
    input  warp_vec_t                   warp_blocked_i,
    input  warp_vec_t                   slot_busy_i,
    input  warp_vec_t                   event_busy_i,
    input  logic        [  MaxCtas-1:0] lsu_busy_i,
    output err_evt_t                    err_o,
    output logic        [          4:0] resident_o
);

  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned NumSlots = Cfg.warps_per_slice;
  localparam int unsigned NumCtas = Cfg.num_cta_slots;
  localparam logic [3:0] DeadlockHold = 4'd15;

  typedef enum logic [2:0] {
    CtaFree,
    CtaPlacing,
    CtaPrep,
    CtaRun,
    CtaReport,
    CtaRelease,
    CtaReleasing
  } cta_phase_e;

  // Launch error reasons
  typedef enum int unsigned {
    BadThreads = 0,
    BadRegs = 1,
    BadGang = 2,
    BadSmem = 3,
    BadFit = 4
  } launch_reason_e;

  // Warps per 256 rows
  function automatic logic [8:0] rows_fit(logic [5:0] row_count);
    unique case (row_count)
      6'd1: return 9'd256;
      6'd2: return 9'd128;
      6'd3: return 9'd85;
      6'd4: return 9'd64;
      6'd5: return 9'd51;
      6'd6: return 9'd42;
      6'd7: return 9'd36;
      6'd8: return 9'd32;
      6'd9: return 9'd28;
      6'd10: return 9'd25;
      6'd11: return 9'd23;
      6'd12: return 9'd21;
      6'd13: return 9'd19;
      6'd14: return 9'd18;
      6'd15: return 9'd17;
      6'd16: return 9'd16;
      default: return 9'd0;
    endcase
  endfunction

  // Staging and launch check
  logic out_of_reset;
  logic stage_valid;
  logic stage_checked;
  cta_desc_t stage;

  logic launch_error;
  logic [4:0] launch_reasons;
  logic [7:0] check_warps;
  lmask_t check_last_live;
  logic [4:0] check_row_count;
  logic [6:0] check_granules;

  assign cta_ready_o = out_of_reset && !stage_valid && !quiesce_i;

  logic [ 4:0] reasons;
  logic [ 8:0] warps_needed;
  logic [ 5:0] rows_needed;
  logic [ 8:0] occupancy;
  logic [10:0] capacity;

  always_comb begin
    warps_needed = 9'((12'(stage.threads) + 12'd7) >> 3);
    rows_needed = 6'((8'(stage.regs) + 8'd3) >> 2);
    occupancy = rows_fit(rows_needed);
    if (occupancy > 9'(NumSlots)) occupancy = 9'(NumSlots);
    capacity = 11'(NumSlices) * 11'(occupancy);

    reasons = '0;
    reasons[BadThreads] = stage.threads == '0 || stage.threads > 11'(MaxThreads);
    reasons[BadRegs] = stage.regs == '0 || stage.regs > 7'(NumRegs);
    reasons[BadGang] = !(stage.gang_size == 3'd1 || stage.gang_size == 3'd2 ||
                         stage.gang_size == 3'd4) || 32'(stage.gang_size) > NumSlices;
    reasons[BadSmem] = 32'(stage.smem_bytes) > Cfg.smem_bytes;
    reasons[BadFit] = !reasons[BadThreads] && !reasons[BadRegs] && 11'(warps_needed) > capacity;
  end

  always_ff @(posedge clk) begin
    if (cta_valid_i && cta_ready_o) stage <= cta_desc_i;
  end

  always_ff @(posedge clk) begin
    launch_error <= reasons != '0;
    launch_reasons <= reasons;
    check_warps <= warps_needed[7:0];
    check_last_live <= (stage.threads[2:0] == 3'd0) ? '1 : lmask_t'((9'(1) << stage.threads[2:0]) - 9'(1));
    check_row_count <= rows_needed[4:0];
    check_granules <= 7'((18'(stage.smem_bytes) + 18'(SmemGranule - 1)) >> 10);
  end

  // Placement engine and barriers
  cta_phase_e [MaxCtas-1:0] phase;
  logic [MaxCtas-1:0][31:0] cta_id;
  logic [MaxCtas-1:0][4:0] cta_row_count;
  logic [MaxCtas-1:0][6:0] cta_granules;
  logic [MaxCtas-1:0] killed;
  logic [MaxCtas-1:0] faulted;
  logic [MaxCtas-1:0] aborted;
  logic [MaxCtas-1:0] first_valid;
  err_rec_t [MaxCtas-1:0] first_error;
  logic [MaxCtas-1:0] kill_pending;
  logic [MaxCtas-1:0][3:0] deadlock_count;
  logic [MaxCtas-1:0] barrier_error_pending;
  cta_t engine_cta;

  logic [MaxCtas-1:0] slot_free;
  logic slot_any;
  cta_t slot_pick;
  logic engine_idle;
  logic engine_start;
  logic placed;
  logic [6:0] placed_smem_base;
  logic init_done;
  logic free_valid;
  cta_t free_cta;
  logic free_ready;
  logic freed;
  cta_t freed_cta;
  warp_vec_t warp_valid;
  warp_vec_t warp_seen;
  cta_t [MaxWarps-1:0] warp_cta;

  always_comb begin
    slot_any  = 1'b0;
    slot_pick = '0;
    for (int c = 0; c < MaxCtas; c++) slot_free[c] = (c < NumCtas) && phase[c] == CtaFree;
    for (int c = MaxCtas - 1; c >= 0; c--) begin
      if (slot_free[c]) begin
        slot_any  = 1'b1;
        slot_pick = cta_t'(c);
      end
    end
  end

  assign engine_start = stage_valid && stage_checked && !launch_error && engine_idle && slot_any &&
      !abort_i;

  gsc_cta_place #(
      .Cfg(Cfg)
  ) u_place (
      .clk,
      .rst_ni,
      .start_i           (engine_start),
      .start_cta_i       (slot_pick),
      .start_warps_i     (check_warps),
      .start_last_live_i (check_last_live),
      .start_row_count_i (check_row_count),
      .start_gang_size_i (stage.gang_size),
      .start_granules_i  (check_granules),
      .start_pc_i        (stage.entry_pc),
      .start_policy_i    (policy_i),
      .start_invalidate_i(stage.invalidate),
      .idle_o            (engine_idle),
      .placed_o          (placed),
      .placed_smem_base_o(placed_smem_base),
      .init_done_o       (init_done),
      .kill_i            (kill_o),
      .abort_i           (abort_i),
      .free_valid_i      (free_valid),
      .free_cta_i        (free_cta),
      .free_row_count_i  (cta_row_count[free_cta]),
      .free_smem_base_i  (cta_info_o[free_cta].smem_base),
      .free_granules_i   (cta_granules[free_cta]),
      .free_ready_o      (free_ready),
      .freed_o           (freed),
      .freed_cta_o       (freed_cta),
      .warp_valid_o      (warp_valid),
      .warp_cta_o        (warp_cta),
      .warp_seen_o       (warp_seen),
      .warp_live_i       (warp_live_i),
      .rf_clear_o        (rf_clear_o),
      .rf_clear_done_i   (rf_clear_done_i),
      .smem_clear_o      (smem_clear_o),
      .smem_clear_done_i (smem_clear_done_i),
      .inv_req_o         (inv_req_o),
      .inv_done_i        (inv_done_i),
      .warp_init_o       (warp_init_o)
  );

  logic [MaxCtas-1:0] barrier_active;
  logic [MaxCtas-1:0] barrier_complete;
  logic [MaxCtas-1:0] waiter_valid;
  warp_t [MaxCtas-1:0] waiter_warp;
  logic [MaxCtas-1:0][2:0] waiter_lane;
  pc_t [MaxCtas-1:0] waiter_pc;

  always_comb begin
    for (int c = 0; c < MaxCtas; c++) begin
      barrier_active[c] = (phase[c] == CtaPrep || phase[c] == CtaRun) && !killed[c];
    end
  end

  gsc_cta_barrier u_barrier (
      .clk,
      .rst_ni,
      .start_i        (placed),
      .start_cta_i    (engine_cta),
      .start_threads_i(cta_info_o[engine_cta].threads),
      .active_i       (barrier_active),
      .dead_i         (killed),
      .warp_cta_i     (warp_cta),
      .init_valid_i   (warp_init_o.valid),
      .init_warp_i    (warp_init_o.warp),
      .init_index_i   (warp_init_o.tid_base[9:3]),
      .bar_arrive_i   (bar_arrive_i),
      .exit_i         (exit_i),
      .bar_release_o  (bar_release_o),
      .complete_o     (barrier_complete),
      .waiter_valid_o (waiter_valid),
      .waiter_warp_o  (waiter_warp),
      .waiter_lane_o  (waiter_lane),
      .waiter_pc_o    (waiter_pc)
  );

  // Per-CTA warp summaries
  logic [MaxCtas-1:0] unseen_any;
  logic [MaxCtas-1:0] live_any;
  logic [MaxCtas-1:0] unblocked_any;
  logic [MaxCtas-1:0] present_any;
  logic [MaxCtas-1:0] lsu_busy_q;
  logic [MaxCtas-1:0] drained_q;

  // The decode scoreboard is left out of presence, because a poisoned
  // destination of a killed or halted warp stays pending for good.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      unseen_any <= '1;
      live_any <= '1;
      unblocked_any <= '1;
      present_any <= '1;
      lsu_busy_q <= '1;
    end else begin
      for (int c = 0; c < MaxCtas; c++) begin
        automatic warp_vec_t member = '0;
        for (int w = 0; w < MaxWarps; w++) member[w] = warp_valid[w] && warp_cta[w] == cta_t'(c);
        unseen_any[c] <= |(member & ~warp_seen);
        live_any[c] <= |(member & warp_live_i);
        unblocked_any[c] <= |(member & warp_live_i & ~warp_blocked_i);
        present_any[c] <= |(member & (slot_busy_i | event_busy_i));
      end
      lsu_busy_q <= lsu_busy_i;
    end
  end

  logic [MaxCtas-1:0] drained;
  logic [MaxCtas-1:0] deadlocked;

  always_comb begin
    for (int c = 0; c < MaxCtas; c++) begin
      drained[c] = phase[c] == CtaRun && !live_any[c] && !present_any[c] && !lsu_busy_q[c] &&
          (killed[c] || !unseen_any[c]);
      deadlocked[c] = phase[c] == CtaRun && !killed[c] && live_any[c] && !unblocked_any[c] &&
          !present_any[c] && !lsu_busy_q[c] && !barrier_complete[c] && !unseen_any[c];
    end
  end

  // A kill is taken in every phase until the CTA is freed and holds back the
  // report and the release, so a late kill still ends in a KILLED report or at
  // least in a dead slot.
  logic [MaxCtas-1:0] killable;
  logic kill_any;
  cta_t kill_pick;
  logic barrier_error_any;
  cta_t barrier_error_pick;
  logic report_any;
  cta_t report_pick;
  logic release_any;
  cta_t release_pick;

  always_comb begin
    for (int c = 0; c < MaxCtas; c++) begin
      killable[c] = phase[c] == CtaPrep || phase[c] == CtaRun || phase[c] == CtaReport ||
          phase[c] == CtaRelease || phase[c] == CtaReleasing;
    end
  end

  always_comb begin
    kill_any = 1'b0;
    kill_pick = '0;
    barrier_error_any = 1'b0;
    barrier_error_pick = '0;
    report_any = 1'b0;
    report_pick = '0;
    release_any = 1'b0;
    release_pick = '0;
    for (int c = MaxCtas - 1; c >= 0; c--) begin
      if (kill_pending[c] && killable[c]) begin
        kill_any  = 1'b1;
        kill_pick = cta_t'(c);
      end
      if (barrier_error_pending[c]) begin
        barrier_error_any  = 1'b1;
        barrier_error_pick = cta_t'(c);
      end
      if (phase[c] == CtaReport && !kill_pending[c] && !kill_req_i[c]) begin
        report_any  = 1'b1;
        report_pick = cta_t'(c);
      end
      if (phase[c] == CtaRelease && !kill_pending[c] && !kill_req_i[c]) begin
        release_any  = 1'b1;
        release_pick = cta_t'(c);
      end
    end
  end

  logic done_free;
  logic launch_report;
  logic abort_report;
  err_rec_t launch_record;
  err_rec_t barrier_record;

  assign done_free = !done_valid_o || done_ready_i;
  assign launch_report = stage_valid && stage_checked && launch_error && !barrier_error_any &&
      done_free;
  assign abort_report = abort_i && stage_valid && stage_checked && !launch_error && done_free &&
      !launch_report;

  always_comb begin
    launch_record = '0;
    launch_record.cls = ErrLaunch;
    launch_record.syndrome = 7'(launch_reasons);
    launch_record.pc = stage.entry_pc;
    launch_record.addr = stage.cta_id;
    barrier_record = '0;
    barrier_record.cls = ErrBarrier;
    barrier_record.cta = barrier_error_pick;
    if (waiter_valid[barrier_error_pick]) begin
      barrier_record.warp = waiter_warp[barrier_error_pick];
      barrier_record.lane = 5'(waiter_lane[barrier_error_pick]);
      barrier_record.pc   = waiter_pc[barrier_error_pick];
    end
  end

  // Decode gets the kill a cycle early, because it registers its kill match.
  assign kill_next_o = '{valid: kill_any, cta: kill_pick};

  // Dead and freed slots
  assign cta_dead_o = killed;
  assign cta_freed_o = '{valid: freed, cta: freed_cta};

  assign free_valid = release_any && free_ready;
  assign free_cta = release_pick;

  function automatic status_e final_status(logic is_aborted, logic is_killed, logic is_faulted);
    if (is_aborted) return StatusAborted;
    if (is_killed) return StatusKilled;
    if (is_faulted) return StatusFault;
    return StatusOk;
  endfunction

  // State
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset <= 1'b0;
      stage_valid <= 1'b0;
      stage_checked <= 1'b0;
      phase <= '{default: CtaFree};
      cta_id <= '0;
      cta_row_count <= '0;
      cta_granules <= '0;
      killed <= '0;
      faulted <= '0;
      aborted <= '0;
      first_valid <= '0;
      first_error <= '0;
      kill_pending <= '0;
      deadlock_count <= '0;
      barrier_error_pending <= '0;
      drained_q <= '0;
      engine_cta <= '0;
      cta_info_o <= '0;
      done_valid_o <= 1'b0;
      done_o <= '0;
      kill_o <= '0;
      err_o <= '0;
      abort_done_o <= 1'b0;
      resident_o <= '0;
    end else begin
      out_of_reset <= 1'b1;
      err_o.valid <= 1'b0;
      kill_o.valid <= 1'b0;
      drained_q <= drained;

      // Staging
      if (cta_valid_i && cta_ready_o) stage_valid <= 1'b1;
      stage_checked <= stage_valid && !(engine_start || launch_report || abort_report);
      if (engine_start || launch_report || abort_report) stage_valid <= 1'b0;

      // Dispatch into a free slot
      if (engine_start) begin
        phase[slot_pick] <= CtaPlacing;
        engine_cta <= slot_pick;
        cta_id[slot_pick] <= stage.cta_id;
        cta_row_count[slot_pick] <= check_row_count;
        cta_granules[slot_pick] <= check_granules;
        killed[slot_pick] <= 1'b0;
        faulted[slot_pick] <= 1'b0;
        aborted[slot_pick] <= 1'b0;
        first_valid[slot_pick] <= 1'b0;
        first_error[slot_pick] <= '0;
        kill_pending[slot_pick] <= 1'b0;
        deadlock_count[slot_pick] <= '0;
        cta_info_o[slot_pick] <= '{
            valid: 1'b0,
            cta_id: stage.cta_id,
            threads: stage.threads,
            param_addr: stage.param_addr,
            smem_base: '0,
            smem_bytes: stage.smem_bytes,
            policy: policy_i
        };
      end
      if (placed && phase[engine_cta] == CtaPlacing) begin
        phase[engine_cta] <= CtaPrep;
        cta_info_o[engine_cta].valid <= 1'b1;
        cta_info_o[engine_cta].smem_base <= placed_smem_base;
      end
      if (init_done && phase[engine_cta] == CtaPrep) phase[engine_cta] <= CtaRun;

      // Kill requests
      for (int c = 0; c < MaxCtas; c++) begin
        if (kill_req_i[c] && killable[c] && !killed[c]) kill_pending[c] <= 1'b1;
      end
      if (kill_any) begin
        kill_o <= '{valid: 1'b1, cta: kill_pick};
        killed[kill_pick] <= 1'b1;
        kill_pending[kill_pick] <= 1'b0;
      end

      // Barrier deadlock watch
      for (int c = 0; c < MaxCtas; c++) begin
        if (!deadlocked[c]) deadlock_count[c] <= '0;
        else if (deadlock_count[c] != DeadlockHold) deadlock_count[c] <= deadlock_count[c] + 4'd1;
        else if (!barrier_error_pending[c]) barrier_error_pending[c] <= 1'b1;
      end

      // Barrier records before launch errors
      if (barrier_error_any) begin
        err_o <= '{valid: 1'b1, irq: 1'b1, rec: barrier_record};
        barrier_error_pending[barrier_error_pick] <= 1'b0;
        deadlock_count[barrier_error_pick] <= '0;
        kill_pending[barrier_error_pick] <= 1'b1;
        if (!first_valid[barrier_error_pick]) begin
          first_valid[barrier_error_pick] <= 1'b1;
          first_error[barrier_error_pick] <= barrier_record;
        end
      end else if (launch_report) begin
        err_o <= '{valid: 1'b1, irq: 1'b1, rec: launch_record};
      end

      // Faults, the lower port first
      for (int f = 1; f >= 0; f--) begin
        automatic cta_t c = fault_i[f].cta;
        if (fault_i[f].valid && (phase[c] == CtaPrep || phase[c] == CtaRun)) begin
          faulted[c] <= 1'b1;
          if (!first_valid[c] && !(barrier_error_any && barrier_error_pick == c)) begin
            first_valid[c] <= 1'b1;
            first_error[c] <= fault_i[f].rec;
          end
        end
      end

      // A record can trail its kill request by a few cycles, so we take it
      // apart from the request.
      for (int k = KillErrSources - 1; k >= 0; k--) begin
        automatic cta_t c = kill_err_i[k].rec.cta;
        if (kill_err_i[k].valid && kill_err_i[k].irq && (phase[c] == CtaPrep || phase[c] == CtaRun ||
            phase[c] == CtaReport) && !first_valid[c] && !(barrier_error_any && barrier_error_pick == c))
        begin
          first_valid[c] <= 1'b1;
          first_error[c] <= kill_err_i[k].rec;
        end
      end

      // Drained CTAs, two samples
      for (int c = 0; c < MaxCtas; c++) begin
        if (drained[c] && drained_q[c]) phase[c] <= CtaReport;
      end

      // Local reset
      if (abort_i) begin
        for (int c = 0; c < MaxCtas; c++) begin
          if (phase[c] == CtaPlacing || phase[c] == CtaPrep || phase[c] == CtaRun) begin
            phase[c]   <= CtaReport;
            aborted[c] <= 1'b1;
          end
        end
      end

      // Completion reports
      if (done_valid_o && done_ready_i) done_valid_o <= 1'b0;
      if (launch_report) begin
        done_valid_o <= 1'b1;
        done_o <= '{cta_id: stage.cta_id, status: StatusLaunchError, first_error: launch_record};
      end else if (abort_report) begin
        done_valid_o <= 1'b1;
        done_o <= '{cta_id: stage.cta_id, status: StatusAborted, first_error: '0};
      end else if (report_any && done_free) begin
        done_valid_o <= 1'b1;
        done_o <= '{
            cta_id: cta_id[report_pick],
            status: final_status(aborted[report_pick], killed[report_pick], faulted[report_pick]),
            first_error: first_valid[report_pick] ? first_error[report_pick] : '0
        };
        phase[report_pick] <= CtaRelease;
        cta_info_o[report_pick].valid <= 1'b0;
      end

      // Release through the free walk
      if (free_valid) phase[free_cta] <= CtaReleasing;
      if (freed) phase[freed_cta] <= CtaFree;

      // Status
      begin
        automatic logic [4:0] count = '0;
        automatic logic busy = stage_valid || done_valid_o;
        for (int c = 0; c < MaxCtas; c++) begin
          if (phase[c] == CtaPrep || phase[c] == CtaRun || phase[c] == CtaReport) begin
            count = count + 5'd1;
          end
          if (phase[c] == CtaPlacing || phase[c] == CtaPrep || phase[c] == CtaRun ||
              phase[c] == CtaReport) begin
            busy = 1'b1;
          end
        end
        resident_o   <= count;
        abort_done_o <= abort_i && !busy;
      end
    end
  end

`ifndef SYNTHESIS
  // The lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_ni) done_valid_o && !done_ready_i |=> done_valid_o
                   && $stable(
      done_o
  ))
  else $error("gsc_cta: completion report changed while stalled");
  assert property (@(posedge clk) disable iff (!rst_ni) cta_valid_i && !cta_ready_o && !quiesce_i
                   |-> stage_valid || !out_of_reset)
  else $error("gsc_cta: launch port refused with an empty staging register");
  assert property (@(posedge clk) disable iff (!rst_ni) warp_init_o.valid |-> phase[warp_init_o.cta]
                   == CtaPrep || phase[warp_init_o.cta] == CtaReport)
  else $error("gsc_cta: warp init for a CTA that is not in prep");
  assert property (@(posedge clk) disable iff (!rst_ni) kill_o.valid |-> phase[kill_o.cta] != CtaFree)
  else $error("gsc_cta: kill of a free CTA slot");
  assert property (@(posedge clk) disable iff (!rst_ni) freed |-> phase[freed_cta] == CtaReleasing)
  else $error("gsc_cta: free walk ended for a CTA that was not releasing");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   kill_o.valid == $past(kill_next_o.valid) &&
                   (!kill_o.valid || kill_o.cta == $past(kill_next_o.cta)))
  else $error("gsc_cta: kill differs from the kill announced a cycle ahead");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
