// Decoder under test, with a signal on each of its ports

  fetch_pkt_t fetch;
  fetch_pkt_t fetch_odd;
  warp_vec_t ibuf_empty;
  fetch_adv_t adv;
  warp_init_t warp_init;
  kill_t kill;
  kill_t kill_next;
  cta_vec_t cta_dead;
  kill_t cta_freed;
  sb_clear_t [MaxSlices-1:0][NumBanks-1:0] sb_clear;
  coll_src_t [MaxSlices-1:0][7:0] coll_src;
  warp_vec_t mem_pass;
  logic quiesce;
  fault_t lsu_fault;
  ord_gnt_t ord_gnt;
  fault_t fault;
  warp_vec_t warp_busy;

  // Scheduler side
  logic [MaxSlices-1:0][MaxSlots-1:0] ready;
  logic [MaxSlices-1:0][MaxSlots-1:0] gang_ready;
  issue_t [MaxSlices-1:0][MaxSlots-1:0] head;
  cta_t [MaxSlices-1:0][MaxSlots-1:0] head_cta;
  issue_t [MaxSlices-1:0] gang;
  logic [MaxSlices-1:0] go;
  logic [MaxSlices-1:0] take;
  logic [MaxSlices-1:0] init_valid;
  slot_t init_slot;
  logic [MaxSlices-1:0][MaxSlots-1:0] kill_slots;
  logic [MaxSlices-1:0] pick_valid;
  slot_t [MaxSlices-1:0] pick_slot;
  logic [MaxSlices-1:0] coll_free_out;
  issue_t [MaxSlices-1:0] stage;
  logic [MaxSlices-1:0] starve;
  logic [MaxSlices-1:0][MaxSlots-1:0] gang_starve;
  logic [MaxSlices-1:0] ord_full;
  logic [MaxSlices-1:0] stalled;
  logic [MaxSlices-1:0] ord_claim;
  logic [MaxSlices-1:0][MaxSlots-1:0] gang_held;
  logic [MaxSlices-1:0] gang_held_here;
  logic [MaxSlices-1:0] gang_held_other;

  gsc_decode #(
      .Cfg(Cfg)
  ) dut (
      .clk                    (clk),
      .rst_ni                 (rst_ni),
      .fetch_i                (fetch),
      .fetch_odd_i            (fetch_odd),
      .ibuf_empty_o           (ibuf_empty),
      .adv_o                  (adv),
      .warp_init_i            (warp_init),
      .kill_i                 (kill),
      .kill_next_i            (kill_next),
      .cta_dead_i             (cta_dead),
      .cta_freed_i            (cta_freed),
      .sb_clear_i             (sb_clear),
      .coll_src_i             (coll_src),
      .mem_pass_i             (mem_pass),
      .quiesce_i              (quiesce),
      .lsu_fault_i            (lsu_fault),
      .ord_gnt_i              (ord_gnt),
      .fault_o                (fault),
      .warp_busy_o            (warp_busy),
      .sched_ready_o          (ready),
      .sched_gang_ready_o     (gang_ready),
      .sched_head_o           (head),
      .sched_head_cta_o       (head_cta),
      .sched_gang_o           (gang),
      .sched_go_o             (go),
      .sched_take_o           (take),
      .sched_init_valid_o     (init_valid),
      .sched_init_slot_o      (init_slot),
      .sched_kill_slots_o     (kill_slots),
      .sched_pick_valid_i     (pick_valid),
      .sched_pick_slot_i      (pick_slot),
      .sched_coll_free_i      (coll_free_out),
      .sched_stage_i          (stage),
      .sched_starve_i         (starve),
      .sched_gang_starve_i    (gang_starve),
      .sched_ord_full_next_i  (ord_full),
      .sched_stalled_i        (stalled),
      .sched_ord_claim_o      (ord_claim),
      .sched_gang_held_o      (gang_held),
      .sched_gang_held_here_o (gang_held_here),
      .sched_gang_held_other_o(gang_held_other)
  );

  // Pulse inputs at rest
  task automatic idle();
    fetch = '0;
    fetch_odd = '0;
    warp_init = '0;
    kill = '0;
    kill_next = '0;
    lsu_fault = '0;
  endtask

  // Every input at rest, before reset is released
  //
  // A testbench that connects slice schedulers defines DECODE_WITH_SCHEDULERS
  // before the include, because their outputs then drive the scheduler side
  // and a procedural write here would be a second driver. Without them quiesce
  // is set, so no slice takes, nothing is picked, every collector is free and
  // no slice starves or stalls.
  task automatic decode_inputs_at_rest();
    idle();
    cta_dead  = '0;
    cta_freed = '0;
    sb_clear  = '0;
    coll_src  = '0;
    mem_pass  = '0;
    ord_gnt   = '0;
`ifdef DECODE_WITH_SCHEDULERS
    quiesce = 1'b0;
`else
    quiesce = 1'b1;
    pick_valid = '0;
    pick_slot = '0;
    coll_free_out = '1;
    starve = '0;
    gang_starve = '0;
    ord_full = '0;
    stalled = '0;
`endif
  endtask
