// Cover points of the test plan, bound into the RTL for the coverage build only

bind gsc_diverge_table gsc_cov_diverge_table #(
    .Splits(MaxSplits)
) cov_diverge_table (
    .clk(clk),
    .rst_ni(rst_ni),
    .w_write(w_write),
    .split_live({
      w_row_q.split[7].state != SplitFree,
      w_row_q.split[6].state != SplitFree,
      w_row_q.split[5].state != SplitFree,
      w_row_q.split[4].state != SplitFree,
      w_row_q.split[3].state != SplitFree,
      w_row_q.split[2].state != SplitFree,
      w_row_q.split[1].state != SplitFree,
      w_row_q.split[0].state != SplitFree
    })
);

bind gsc_diverge gsc_cov_diverge cov_diverge (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .rejoin_req(rejoin_req_w),
    .gang_width(gang_width_i)
);

bind gsc_gang gsc_cov_gang cov_gang (
    .clk   (clk),
    .rst_ni(rst_ni),
    .joined(gang_joined_o),
    .width (gang_width_o)
);

bind gsc_lsu_axi gsc_cov_lsu_axi #(
    .CountBits     (CountBits),
    .WriteCountBits(WriteCountBits),
    .DataReads     (MshrCount),
    .ReadLimit     (ReadLimit),
    .MaxWrites     (Cfg.max_writes)
) cov_lsu_axi (
    .clk   (clk),
    .rst_ni(rst_ni),
    .reads (reads_outstanding),
    .writes(writes_outstanding)
);

bind gsc_ras_log gsc_cov_ras_log #(
    .NumErrSources(NumErrSources)
) cov_ras_log (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .event_valid(event_valid),
    .event_q    (event_q),
    .slot_valid (slot_valid),
    .slot_entry (slot_entry),
    .plain_wait (plain_wait),
    .moving     (moving),
    .count      (count),
    .dropped    (dropped),
    .overflow   (overflow_o)
);

bind gsc_rf_wqueue gsc_cov_rf_wqueue #(
    .CountBits(WqCountBits),
    .Depth    (WqDepth)
) cov_rf_wqueue (
    .clk   (clk),
    .rst_ni(rst_ni),
    .count (count)
);

bind gsc_collector gsc_cov_collector #(
    .Colls(Colls)
) cov_collector (
    .clk   (clk),
    .rst_ni(rst_ni),
    .busy  (busy_q)
);

bind gsc_coll_arb gsc_cov_coll_arb #(
    .Colls   (Colls),
    .Banks   (NumBanks),
    .BankBits(BankBits)
) cov_coll_arb (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .req        (req_i),
    .req_bank   (req_bank_i),
    .scrub_valid(scrub_valid)
);

bind gsc_lsu_smem gsc_cov_lsu_smem #(
    .GroupLanes(GroupLanes)
) cov_lsu_smem (
    .clk   (clk),
    .rst_ni(rst_ni),
    .access(state == StateAccess),
    .store (store),
    .served(served),
    .word  (word)
);

bind gsc_lsu_l1 gsc_cov_lsu_l1 #(
    .MshrCount(MshrCount)
) cov_lsu_l1 (
    .clk       (clk),
    .rst_ni    (rst_ni),
    .merge     (merge),
    .mshr_valid(mshr_valid)
);

bind gsc_cta_barrier gsc_cov_cta_barrier cov_cta_barrier (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .arrivals   (arrivals),
    .gone       (gone),
    .start      (start_i),
    .start_cta  (start_cta_i),
    .release_bar(bar_release_o)
);

// A staged descriptor that passed its checks and waits for the engine or a slot
bind gsc_cta gsc_cov_cta cov_cta (
    .clk    (clk),
    .rst_ni (rst_ni),
    .waiting(stage_valid && stage_checked && !launch_error && !(engine_idle && slot_any))
);

bind gsc_sched gsc_cov_sched cov_sched (
    .clk           (clk),
    .rst_ni        (rst_ni),
    .pick_offer    (pick_offer),
    .gang_load     (gang_i.valid),
    .claim         (starve_o),
    .starving_ready(starving_ready != '0)
);

bind gsc_core gsc_cov_core cov_core (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .local_reset(u_ras.local_state != 3'd0),
    .quiesce    (u_ras.ctrl_quiesce),
    .reads      (u_lsu.u_axi.reads_outstanding != '0)
);

// Every testbench top writes its counts at the end
bind gsc_tb_top gsc_cov_dump cov_dump ();
bind tb_collector gsc_cov_dump cov_dump ();
bind tb_cta gsc_cov_dump cov_dump ();
bind tb_diverge gsc_cov_dump cov_dump ();
bind tb_exec gsc_cov_dump cov_dump ();
bind tb_decode_instr gsc_cov_dump cov_dump ();
bind tb_ifetch gsc_cov_dump cov_dump ();
bind tb_issue gsc_cov_dump cov_dump ();
bind tb_sched_claim gsc_cov_dump cov_dump ();
bind tb_gang gsc_cov_dump cov_dump ();
bind tb_gsc_lsu gsc_cov_dump cov_dump ();
bind tb_ras gsc_cov_dump cov_dump ();
