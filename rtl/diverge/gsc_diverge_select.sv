// Event select of one slice's split and merge tables. Resolutions from the
// ordered path go first, through a four-entry queue, and parks,
// initializations and re-joins wait as one pending bit per slot. The chosen
// event leaves with its warp's running context, for the table's read.
module gsc_diverge_select
  import gsc_pkg::*;
  import gsc_diverge_pkg::*;
(
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */  // the synchronous use is the assertions' disable
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input resolve_t  res_i,
    input logic      res_entry_i,
    input slot_vec_t init_req_i,
    input slot_vec_t park_req_i,
    input slot_vec_t rejoin_req_i,
    input slot_vec_t drop_i,

    input split_t    [MaxSlots-1:0] ctx_split_i,
    input pc_t       [MaxSlots-1:0] ctx_pc_i,
    input lmask_t    [MaxSlots-1:0] ctx_mask_i,
    input slot_vec_t                ctx_linked_i,
    input slot_vec_t                ctx_stop_valid_i,
    input pc_t       [MaxSlots-1:0] ctx_stop_pc_i,
    input lmask_t    [MaxSlots-1:0] live_i,
    input slot_vec_t                merge_en_i,

    output stage_t          sel_o,
    output slot_vec_t       busy_o,
    output slot_vec_t       entry_busy_o,
    output logic            credit_o,
    output logic      [2:0] entries_o
);

  // Running context as the select stage reads it
  typedef struct packed {
    split_t split;
    lmask_t mask;
    logic   merge_en;
    logic   linked;
    logic   stop_valid;
    ipc_t   stop_pc;
    ipc_t   pc;
  } running_t;

  localparam int unsigned StarveLimit = 7;

  // Pending requests
  //
  // The round-robin pick runs one cycle ahead into pick_slot_q, so that the
  // select stage starts from flops. A picked slot stays pending until it is
  // served or dropped.
  slot_vec_t init_pend_q;
  slot_vec_t park_pend_q;
  slot_vec_t rejoin_pend_q;
  slot_vec_t init_pend_d;
  slot_vec_t park_pend_d;
  slot_vec_t rejoin_pend_d;
  slot_vec_t pend_q;
  slot_vec_t served;
  logic      take_req;
  slot_vec_t next_gnt;
  logic      next_valid;
  logic      pick_valid_q;
  slot_t     pick_slot_q;
  logic      pick_hold;
  logic      req_valid;
  slot_t     req_slot;
  event_e    req_kind;

  assign pend_q    = init_pend_q | park_pend_q | rejoin_pend_q;
  assign req_valid = pick_valid_q;
  assign req_slot  = pick_slot_q;

  always_comb begin
    if (init_pend_q[req_slot]) begin
      req_kind = EventInit;
    end else if (rejoin_pend_q[req_slot]) begin
      req_kind = EventRejoin;
    end else begin
      req_kind = EventPark;
    end
  end

  assign served = take_req ? slot_vec_t'(1) << req_slot : '0;
  assign init_pend_d = (init_pend_q & ~served & ~drop_i) | init_req_i;
  assign rejoin_pend_d = (rejoin_pend_q & ~(served & ~init_pend_q) & ~drop_i) | rejoin_req_i;
  assign park_pend_d = (park_pend_q & ~(served & ~init_pend_q & ~rejoin_pend_q) & ~drop_i) |
      park_req_i;
  assign pick_hold = req_valid && !take_req && !drop_i[req_slot];

  gsc_rr_arb #(
      .N(MaxSlots)
  ) u_req_arb (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .req_i    (init_pend_d | park_pend_d | rejoin_pend_d),
      .advance_i(!pick_hold),
      .gnt_o    (next_gnt),
      .valid_o  (next_valid)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_slot_q  <= '0;
    end else if (!pick_hold) begin
      pick_valid_q <= next_valid;
      for (int t = 0; t < MaxSlots; t++) begin
        if (next_gnt[t]) pick_slot_q <= slot_t'(t);
      end
    end
  end

  // Event select
  //
  // A request that has waited StarveLimit cycles goes ahead of the
  // resolutions, which wait in the queue meanwhile. Every entry holds an event
  // credit of the gang arbiter, so the queue cannot overflow. A void entry
  // (its warp gone or dropped) leaves without the select stage.
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueBits = $clog2(QueueDepth + 1);

  resolve_t [QueueDepth-1:0] queue_q;
  logic     [ QueueBits-1:0] queue_count_q;
  logic     [           2:0] starve_q;
  logic                      forced;
  resolve_t                  head_res;
  logic                      head_entry;
  logic                      head_live;
  logic                      head_leaves;
  logic                      from_queue;
  logic                      queue_push;
  /* verilator lint_off UNUSEDSIGNAL */  // the select stage has its own valid
  resolve_t                  pick_res;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      sel_valid;
  event_e                    sel_kind;
  slot_t                     sel_slot;

  assign from_queue = queue_count_q != '0;
  assign head_res   = from_queue ? queue_q[0] : res_i;
  assign head_entry = from_queue || res_entry_i;
  assign head_live  = head_entry && head_res.valid && !drop_i[head_res.slot];

  // A forced request never overtakes a queued resolution of its own slot
  logic queued_same_slot;

  always_comb begin
    queued_same_slot = 1'b0;
    for (int i = 0; i < QueueDepth; i++) begin
      if (QueueBits'(i) < queue_count_q && queue_q[i].slot == req_slot) queued_same_slot = 1'b1;
    end
  end

  assign forced      = req_valid && (starve_q == 3'(StarveLimit)) && !queued_same_slot;
  assign take_req    = req_valid && (forced || !head_live);
  assign head_leaves = head_entry && (!head_live || !take_req);
  assign queue_push  = res_entry_i && (from_queue || !head_leaves);
  assign pick_res    = (head_live && !take_req) ? head_res : '0;
  assign credit_o    = head_leaves;

  assign sel_valid   = take_req ? !drop_i[req_slot] : head_live;
  assign sel_kind    = take_req ? req_kind : pick_res.kind;
  assign sel_slot    = take_req ? req_slot : pick_res.slot;

  // Running context read
  //
  // Both candidate slots come from flops, so we read both contexts and choose
  // between request and resolution last. The comparisons wait for the correct
  // stage, to keep this one short.
  slot_t    res_slot;
  running_t req_ctx;
  running_t res_ctx;
  running_t sel_ctx;
  stage_t   sel;

  assign res_slot = head_res.slot;

  always_comb begin
    req_ctx.split      = ctx_split_i[req_slot];
    req_ctx.mask       = (req_kind == EventInit) ? live_i[req_slot] : ctx_mask_i[req_slot];
    req_ctx.merge_en   = merge_en_i[req_slot];
    req_ctx.linked     = ctx_linked_i[req_slot];
    req_ctx.stop_valid = ctx_stop_valid_i[req_slot];
    req_ctx.stop_pc    = ipc_of(ctx_stop_pc_i[req_slot]);
    req_ctx.pc         = ipc_of(ctx_pc_i[req_slot]);

    res_ctx.split      = ctx_split_i[res_slot];
    res_ctx.mask       = ctx_mask_i[res_slot];
    res_ctx.merge_en   = merge_en_i[res_slot];
    res_ctx.linked     = ctx_linked_i[res_slot];
    res_ctx.stop_valid = ctx_stop_valid_i[res_slot];
    res_ctx.stop_pc    = ipc_of(ctx_stop_pc_i[res_slot]);
    res_ctx.pc         = ipc_of(ctx_pc_i[res_slot]);
  end

  assign sel_ctx = take_req ? req_ctx : res_ctx;

  always_comb begin
    sel            = '0;
    sel.valid      = sel_valid;
    sel.kind       = sel_kind;
    sel.slot       = sel_slot;
    sel.split      = sel_ctx.split;
    sel.mask       = sel_ctx.mask;
    sel.merge_en   = sel_ctx.merge_en;
    sel.linked     = sel_ctx.linked;
    sel.stop_valid = sel_ctx.stop_valid;
    sel.stop_pc    = sel_ctx.stop_pc;
    sel.pc         = sel_ctx.pc;
    sel.target_pc  = ipc_of(pick_res.target);
    sel.fall_pc    = ipc_of(pick_res.fall);
    sel.reconv_pc  = ipc_of(pick_res.reconv);
    sel.gang_split = pick_res.gang_split;
    sel.epoch      = pick_res.epoch;
    sel.taken      = pick_res.taken;
    if (sel_kind == EventExit) sel.mask = pick_res.lanes;
  end

  assign sel_o = sel;

  // Requests and the starvation count
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_pend_q   <= '0;
      park_pend_q   <= '0;
      rejoin_pend_q <= '0;
      starve_q      <= '0;
    end else begin
      init_pend_q   <= init_pend_d;
      park_pend_q   <= park_pend_d;
      rejoin_pend_q <= rejoin_pend_d;
      if (!req_valid || take_req) begin
        starve_q <= '0;
      end else if (starve_q != 3'(StarveLimit)) begin
        starve_q <= starve_q + 3'd1;
      end
    end
  end

  // Resolution queue, shifted toward entry 0
  resolve_t [QueueDepth-1:0] queue_d;
  logic     [ QueueBits-1:0] queue_count_d;
  logic     [ QueueBits-1:0] queue_tail;

  always_comb begin
    queue_d = queue_q;
    queue_count_d = queue_count_q;
    if (from_queue && head_leaves) begin
      for (int i = 0; i < QueueDepth - 1; i++) queue_d[i] = queue_q[i+1];
      queue_d[QueueDepth-1] = '0;
      queue_count_d = queue_count_d - 1'b1;
    end
    queue_tail = queue_count_d;
    if (queue_push) begin
      for (int i = 0; i < QueueDepth; i++) begin
        if (queue_tail == QueueBits'(i)) queue_d[i] = res_i;
      end
      queue_count_d = queue_count_d + 1'b1;
    end
    for (int i = 0; i < QueueDepth; i++) begin
      if (drop_i[queue_d[i].slot]) queue_d[i].valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_q       <= '0;
      queue_count_q <= '0;
    end else begin
      queue_q       <= queue_d;
      queue_count_q <= queue_count_d;
    end
  end

  assign entries_o = queue_count_q;

  // Busy before the table's stages
  //
  // Requests count at their source, to keep the request choice off this path
  // (an untaken request stays pending).
  slot_vec_t busy_stage;

  always_comb begin
    busy_stage = '0;
    if (req_valid) busy_stage[req_slot] = 1'b1;
    if (res_i.valid) busy_stage[res_i.slot] = 1'b1;
    for (int i = 0; i < QueueDepth; i++) begin
      if (QueueBits'(i) < queue_count_q && queue_q[i].valid) busy_stage[queue_q[i].slot] = 1'b1;
    end
    busy_o = init_pend_d | park_pend_d | rejoin_pend_d | (busy_stage & ~drop_i);
  end

  // Queue entries for the drain
  //
  // Void entries count as well, because they still hold their credit.
  slot_vec_t entry_busy_d;

  always_comb begin
    entry_busy_d = '0;
    if (res_entry_i) entry_busy_d[res_i.slot] = 1'b1;
    for (int i = 0; i < QueueDepth; i++) begin
      if (QueueBits'(i) < queue_count_d) entry_busy_d[queue_d[i].slot] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_busy_o <= '0;
    end else begin
      entry_busy_o <= entry_busy_d;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) res_i.valid |-> res_entry_i)
  else $error("gsc_diverge_select: resolution without an entry");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   queue_push |-> queue_count_q < QueueBits'(QueueDepth) || head_leaves)
  else $error("gsc_diverge_select: resolution arrived at a full queue");

  assert property (@(posedge clk) disable iff (!rst_ni) res_entry_i |-> queue_push || credit_o)
  else $error("gsc_diverge_select: entry neither queued nor returned");

  assert property (@(posedge clk) disable iff (!rst_ni) queue_count_q <= QueueBits'(QueueDepth))
  else $error("gsc_diverge_select: queue count past its depth");

  assert property (@(posedge clk) disable iff (!rst_ni) pick_valid_q |-> pend_q[pick_slot_q])
  else $error("gsc_diverge_select: picked slot has no pending request");
`endif

endmodule
