// Split and merge tables of two warp slots, driven by a model of the running contexts
module gsc_diverge_table_fv
  import gsc_pkg::*;
  import gsc_diverge_pkg::*;
#(
    parameter int unsigned ChoiceBits = 128
) (
    input logic                  clk,
    input logic                  rst_ni,
    input logic [ChoiceBits-1:0] choice_i
);

  localparam int unsigned Slots = 2;

  // Cycles from an event to its context load
  localparam int unsigned LoadBound = 12;
  localparam int unsigned WaitBits = 4;

  typedef enum logic [2:0] {
    ActNone,
    ActBranch,
    ActExit,
    ActBar,
    ActStep,
    ActPark
  } action_e;

  typedef struct packed {
    logic             slot;
    action_e          action;
    logic [2:0]       target;
    logic [2:0]       fall;
    logic [2:0]       reconv;
    lmask_t           lanes;
    logic             init;
    logic [2:0]       init_pc;
    lmask_t           init_live;
    logic [Slots-1:0] barrier_done;
    logic [Slots-1:0] request;
    logic [5:0]       kill;
  } choice_t;

  choice_t choice;
  assign choice = choice_t'(choice_i[$bits(choice_t)-1:0]);

  function automatic pc_t pc_at(logic [2:0] index);
    return pc_t'({index, 3'b000});
  endfunction

  // Unit under test
  resolve_t                  res;
  slot_vec_t                 init_req;
  slot_vec_t                 park_req;
  slot_vec_t                 drop;
  split_t     [MaxSlots-1:0] ctx_split;
  pc_t        [MaxSlots-1:0] ctx_pc;
  lmask_t     [MaxSlots-1:0] ctx_mask;
  slot_vec_t                 ctx_linked;
  slot_vec_t                 ctx_stop_valid;
  pc_t        [MaxSlots-1:0] ctx_stop_pc;
  lmask_t     [MaxSlots-1:0] live;
  slot_vec_t                 epoch;
  slot_vec_t                 dead;
  ctx_load_t                 load;
  slot_vec_t                 busy;
  table_err_t                table_err;

  gsc_diverge_table #(
      .NumSlots(Slots)
  ) u_table (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .res_i           (res),
      .res_entry_i     (res.valid),
      .init_req_i      (init_req),
      .park_req_i      (park_req),
      .rejoin_req_i    ('0),
      .drop_i          (drop),
      .ctx_split_i     (ctx_split),
      .ctx_pc_i        (ctx_pc),
      .ctx_mask_i      (ctx_mask),
      .ctx_linked_i    (ctx_linked),
      .ctx_stop_valid_i(ctx_stop_valid),
      .ctx_stop_pc_i   (ctx_stop_pc),
      .live_i          (live),
      .merge_en_i      ('1),
      .epoch_i         (epoch),
      .dead_i          (dead),
      .load_o          (load),
      .busy_o          (busy),
      .entry_busy_o    (),
      .credit_o        (),
      .entries_o       (),
      .err_o           (table_err)
  );

  // Running contexts. As in gsc_diverge_warp, a warp has at most one event
  // in the table, because its context is invalid from the event until the
  // write stage loads it. PCs come from eight instructions, merge is always
  // enabled, and no gang takes part.
  logic      [Slots-1:0] placed_q;
  logic      [Slots-1:0] ctx_valid_q;
  logic      [Slots-1:0] inflight_q;
  logic      [Slots-1:0] dead_q;
  ctx_load_t [Slots-1:0] ctx_q;
  lmask_t    [Slots-1:0] live_q;
  logic      [Slots-1:0] epoch_q;
  pc_t       [Slots-1:0] init_pc_q;
  event_e    [Slots-1:0] kind_q;

  logic      [Slots-1:0] runnable;
  logic      [Slots-1:0] at_stop;

  // The scheduling proof (FV_SCHED) leaves the row contents out: any placed
  // warp may raise any event, and the event counts as answered when it
  // leaves the write stage, with or without a context load.
  logic                  answer;
  logic                  answer_slot;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      runnable[slot] = placed_q[slot] && ctx_valid_q[slot] && !inflight_q[slot] &&
          !dead_q[slot] && live_q[slot] != '0 &&
          (ctx_q[slot].ready || (ctx_q[slot].waiting && ctx_q[slot].epoch != epoch_q[slot]));
      at_stop[slot] = ctx_q[slot].stop_valid && ctx_q[slot].pc == ctx_q[slot].stop_pc;
`ifdef FV_SCHED
      runnable[slot] = placed_q[slot] && ctx_valid_q[slot] && !inflight_q[slot] &&
          !dead_q[slot] && live_q[slot] != '0;
      at_stop[slot] = 1'b0;
`endif
    end
  end

`ifdef FV_SCHED
  assign answer = u_table.w_q.valid && !drop[u_table.w_q.slot] && !dead[u_table.w_q.slot];
  assign answer_slot = u_table.w_q.slot[0];
`else
  assign answer = load.valid;
  assign answer_slot = load.slot[0];
`endif

  // Events of this cycle
  logic slot;
  logic act;
  logic kill_valid;
  logic kill_slot;

  assign slot       = choice.slot;
  assign kill_valid = &choice.kill[5:1];
  assign kill_slot  = choice.kill[0];

  always_comb begin
    res      = '0;
    init_req = '0;
    park_req = '0;
    act      = 1'b0;

    if (choice.init && !placed_q[slot] && choice.init_live != '0 && !inflight_q[slot]) begin
      init_req[slot] = 1'b1;
      act = 1'b1;
    end else if (runnable[slot]) begin
      // A split at its stop PC can only park
      if (at_stop[slot] && choice.action != ActNone) begin
        park_req[slot] = 1'b1;
        act = 1'b1;
      end else begin
        unique case (choice.action)
          ActBranch: begin
            res.valid  = 1'b1;
            res.kind   = EventBranch;
            res.taken  = choice.lanes;
            res.target = pc_at(choice.target);
            res.fall   = pc_at(choice.fall);
            res.reconv = pc_at(choice.reconv);
          end
          ActExit: begin
            if ((choice.lanes & ctx_q[slot].mask) != '0) begin
              res.valid = 1'b1;
              res.kind  = EventExit;
              res.lanes = choice.lanes & ctx_q[slot].mask;
            end
`ifdef FV_SCHED
            res.valid = 1'b1;
            res.kind  = EventExit;
            res.lanes = choice.lanes;
`endif
          end
          ActBar: begin
            res.valid = 1'b1;
            res.kind  = EventBar;
            res.fall  = pc_at(choice.fall);
            res.epoch = epoch_q[slot];
          end
          ActPark: begin
`ifdef FV_SCHED
            park_req[slot] = 1'b1;
            act = 1'b1;
`endif
            if (ctx_q[slot].stop_valid) begin
              park_req[slot] = 1'b1;
              act = 1'b1;
            end
          end
          default: ;
        endcase
        res.slot = slot_t'(slot);
        if (res.valid) act = 1'b1;
      end
    end

    // The kill cycle's own event is dropped with it
    if (kill_valid && kill_slot == slot) begin
      res.valid = 1'b0;
      init_req = '0;
      park_req = '0;
      act = 1'b0;
    end
  end

  always_comb begin
    drop = '0;
    dead = '0;
    ctx_split = '0;
    ctx_pc = '0;
    ctx_mask = '0;
    ctx_linked = '0;
    ctx_stop_valid = '0;
    ctx_stop_pc = '0;
    live = '0;
    epoch = '0;
    if (kill_valid) drop[kill_slot] = 1'b1;
    for (int index = 0; index < Slots; index++) begin
      dead[index] = dead_q[index];
      ctx_split[index] = ctx_q[index].split;
      ctx_pc[index] = placed_q[index] && ctx_valid_q[index] ? ctx_q[index].pc : init_pc_q[index];
      ctx_mask[index] = ctx_q[index].mask;
      ctx_linked[index] = ctx_q[index].linked;
      ctx_stop_valid[index] = ctx_q[index].stop_valid;
      ctx_stop_pc[index] = ctx_q[index].stop_pc;
      live[index] = live_q[index];
      epoch[index] = epoch_q[index];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      placed_q    <= '0;
      ctx_valid_q <= '0;
      inflight_q  <= '0;
      dead_q      <= '0;
      ctx_q       <= '0;
      live_q      <= '0;
      epoch_q     <= '0;
      init_pc_q   <= '0;
      kind_q      <= {Slots{EventInit}};
    end else begin
      for (int index = 0; index < Slots; index++) begin
        if (choice.barrier_done[index]) epoch_q[index] <= !epoch_q[index];
      end

      if (act) begin
        inflight_q[slot] <= 1'b1;
        ctx_valid_q[slot] <= 1'b0;
        kind_q[slot] <= init_req[slot] ? EventInit : park_req[slot] ? EventPark : res.kind;
      end
      if (init_req[slot]) begin
        placed_q[slot]  <= 1'b1;
        dead_q[slot]    <= 1'b0;
        live_q[slot]    <= choice.init_live;
        init_pc_q[slot] <= pc_at(choice.init_pc);
      end
      if (res.valid && res.kind == EventExit) live_q[slot] <= live_q[slot] & ~res.lanes;

      // Straight-line advance of the running split
      if (runnable[slot] && !act && choice.action == ActStep && !at_stop[slot]) begin
        ctx_q[slot].pc <= pc_at(3'(ctx_q[slot].pc[5:3] + 3'd1));
      end

      if (load.valid) ctx_q[load.slot[0]] <= load;
      if (answer) begin
        ctx_valid_q[answer_slot] <= 1'b1;
        inflight_q[answer_slot]  <= 1'b0;
      end

      // A kill drops the warp's event, and the slot is placed again later
      if (kill_valid) begin
        dead_q[kill_slot]      <= 1'b1;
        placed_q[kill_slot]    <= 1'b0;
        inflight_q[kill_slot]  <= 1'b0;
        ctx_valid_q[kill_slot] <= 1'b0;
      end
    end
  end

  // Waiting time of each warp's event
  logic [Slots-1:0][WaitBits-1:0] wait_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int index = 0; index < Slots; index++) begin
        if (!inflight_q[index] || (answer && answer_slot == index[0])) wait_q[index] <= '0;
        else if (wait_q[index] != '1) wait_q[index] <= wait_q[index] + 1'b1;
      end
    end
  end

  // The row as written back
  logic   write;
  logic   write_slot;
  lmask_t covered;
  logic   overlap;

  assign write      = u_table.w_write;
  assign write_slot = u_table.w_q.slot[0];

  always_comb begin
    covered = '0;
    overlap = 1'b0;
    for (int index = 0; index < MaxSplits; index++) begin
      if (u_table.w_row_q.split[index].state != SplitFree) begin
        overlap = overlap || ((covered & u_table.w_row_q.split[index].mask) != '0);
        covered = covered | u_table.w_row_q.split[index].mask;
      end
      if (u_table.w_row_q.merge[index].valid) begin
        overlap = overlap || ((covered & u_table.w_row_q.merge[index].arrived) != '0);
        covered = covered | u_table.w_row_q.merge[index].arrived;
      end
    end
  end

`ifdef FORMAL
  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;
  assume property (@(posedge clk) rst_ni == init_q);
`endif

  // Properties, each as one expression for the proof
`ifdef FV_SCHED
  assert property (@(posedge clk) !rst_ni || !answer || inflight_q[answer_slot]);
  for (genvar index = 0; index < Slots; index++) begin : g_sched
    assert property (@(posedge clk) !rst_ni || wait_q[index] <= WaitBits'(LoadBound));
  end
`else
  assert property (@(posedge clk) !rst_ni || !write || !overlap);
  assert property (@(posedge clk) !rst_ni || !write || covered == live_q[write_slot]);

  // A load answers the event in flight of its warp, once and in time
  assert property (@(posedge clk) !rst_ni || !load.valid ||
                   (load.slot < slot_t'(Slots) && inflight_q[load.slot[0]]));
  assert property (@(posedge clk) !rst_ni || table_err.valid == 1'b0);
  for (genvar index = 0; index < Slots; index++) begin : g_slot
    assert property (@(posedge clk) !rst_ni || wait_q[index] <= WaitBits'(LoadBound));
  end

  // An initialization loads split 0 with the whole live mask at the initial PC
  assert property (@(posedge clk) !rst_ni || !load.valid || kind_q[load.slot[0]] != EventInit ||
                   (load.split == '0 && load.ready && load.mask == live_q[load.slot[0]] &&
                    load.pc == init_pc_q[load.slot[0]] && !load.stop_valid));

  // Never more than eight splits or merge entries
  assert property (@(posedge clk) !rst_ni || !u_table.m_q.valid || !u_table.m_alloc_fail);

  // The loaded split runs a part of the live threads
  assert property (@(posedge clk) !rst_ni || !load.valid ||
                   (load.mask & ~live_q[load.slot[0]]) == '0);
`endif

`ifndef FORMAL
`ifdef FV_SCHED
  // Any event may come in this environment, so the table's own checks are
  // off, as they are in the proof
  initial $assertoff(0, u_table);

  assert property (@(posedge clk) disable iff (!rst_ni) answer |-> inflight_q[answer_slot])
  else $error("slot %0d: answer without an event", answer_slot);

  for (genvar index = 0; index < Slots; index++) begin : g_seq_sched
    assert property (@(posedge clk) disable iff (!rst_ni) $rose(
        inflight_q[index]
    ) |-> ##[0:LoadBound] (answer && answer_slot == index[0]) || !inflight_q[index])
    else $error("slot %0d: event not answered in time", index);
  end
`else
  // The same properties as sequences, for the simulator
  assert property (@(posedge clk) disable iff (!rst_ni)
                   write |-> !overlap && covered == live_q[write_slot])
  else $error("slot %0d: written row does not split the live threads", write_slot);

  assert property (@(posedge clk) disable iff (!rst_ni)
                   load.valid |-> inflight_q[load.slot[0]] &&
                   (load.mask & ~live_q[load.slot[0]]) == '0)
  else $error("slot %0d: load without an event", load.slot);

  assert property (@(posedge clk) disable iff (!rst_ni)
                   load.valid && kind_q[load.slot[0]] == EventInit |->
                   load.split == '0 && load.mask == live_q[load.slot[0]] &&
                   load.pc == init_pc_q[load.slot[0]])
  else $error("slot %0d: initialization loads the wrong context", load.slot);

  assert property (@(posedge clk) disable iff (!rst_ni) u_table.m_q.valid |-> !u_table.m_alloc_fail)
  else $error("slot %0d: no free split or merge entry", u_table.m_q.slot);

  assert property (@(posedge clk) disable iff (!rst_ni) !table_err.valid)
  else $error("slot %0d: table error", table_err.slot);

  for (genvar index = 0; index < Slots; index++) begin : g_seq_slot
    assert property (@(posedge clk) disable iff (!rst_ni) $rose(
        inflight_q[index]
    ) |-> ##[0:LoadBound] (load.valid && load.slot[0] == index[0]) || !inflight_q[index])
    else $error("slot %0d: event lost", index);
  end
`endif
`endif

endmodule
