// Slice scheduler under test, with a signal on each of its ports

  typedef logic [MaxSlots-1:0] slot_vec_t;

  issue_t issue;
  logic coll_free;
  logic [3:0] ord_held;
  logic ord_full_next;
  logic stalled;
  logic ord_claim;
  logic backlog;
  logic quiesce;
  perf_evt_t perf;
  logic [15:0] watchdog_limit;
  err_evt_t err;

  // Decoder side
  slot_vec_t ready;
  slot_vec_t gang_ready;
  slot_vec_t gang_held;
  logic gang_held_here;
  logic gang_held_other;
  issue_t [MaxSlots-1:0] head;
  cta_t [MaxSlots-1:0] head_cta;
  issue_t gang;
  logic go;
  logic take;
  logic init_valid;
  slot_t init_slot;
  slot_vec_t kill_slots;
  logic pick_valid;
  slot_t pick_slot;
  logic coll_free_out;
  issue_t stage;
  logic starve;
  slot_vec_t gang_starve;

  gsc_sched #(
      .Cfg  (Cfg),
      .Slice(Slice)
  ) dut (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .issue_o          (issue),
      .coll_free_i      (coll_free),
      .ord_held_i       (ord_held),
      .ord_full_next_o  (ord_full_next),
      .stalled_o        (stalled),
      .ord_claim_i      (ord_claim),
      .backlog_i        (backlog),
      .quiesce_i        (quiesce),
      .perf_o           (perf),
      .watchdog_limit_i (watchdog_limit),
      .err_o            (err),
      .ready_i          (ready),
      .gang_ready_i     (gang_ready),
      .gang_held_i      (gang_held),
      .gang_held_here_i (gang_held_here),
      .gang_held_other_i(gang_held_other),
      .head_i           (head),
      .head_cta_i       (head_cta),
      .gang_i           (gang),
      .go_i             (go),
      .take_i           (take),
      .init_valid_i     (init_valid),
      .init_slot_i      (init_slot),
      .kill_slots_i     (kill_slots),
      .pick_valid_o     (pick_valid),
      .pick_slot_o      (pick_slot),
      .coll_free_o      (coll_free_out),
      .stage_o          (stage),
      .starve_o         (starve),
      .gang_starve_o    (gang_starve)
  );

  // A lone add or global store for one slot
  function automatic issue_t instruction(bit store, int slot);
    issue_t entry;
    entry = '0;
    entry.slot = slot_t'(slot);
    entry.mask = '1;
    entry.group = smask_t'(1 << Slice);
    entry.dec.op = store ? OpStg : OpAdd;
    entry.dec.pipe = store ? PipeMem : PipeInt;
    return entry;
  endfunction

  // Every input at rest before reset is released, with the collectors free, no
  // warp ready and the issue stage passing on
  task automatic sched_inputs_at_rest();
    coll_free = 1'b1;
    ord_held = '0;
    ord_claim = 1'b0;
    backlog = 1'b0;
    quiesce = 1'b0;
    watchdog_limit = '0;
    ready = '0;
    gang_ready = '0;
    gang_held = '0;
    gang_held_here = 1'b0;
    gang_held_other = 1'b0;
    head = '0;
    head_cta = '0;
    gang = '0;
    go = 1'b1;
    init_valid = 1'b0;
    init_slot = '0;
    kill_slots = '0;
  endtask

  // Decode's take, from its rule: quiesce clear, and the stage empty or its
  // instruction leaving on go. A killed stage does not count as empty.
  assign take = !quiesce && (!stage.valid || go);
