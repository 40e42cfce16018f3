// Global coalescer, one 128-byte line piece per cycle. Each cycle the held
// instruction gives up the lanes that share the line of its lowest remaining
// lane. A second instruction can wait behind the held one, so the ready
// toward the input is a flop. Pieces wait for the L1 in a two-entry queue,
// whose head builds the store data and byte strobes, and the highest lane wins
// a word that several lanes write.
module gsc_lsu_coalesce
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_ni,
    input  logic                        instr_valid_i,
    output logic                        instr_ready_o,
    input  global_instr_t               instr_i,
    output logic                        issue_o,
    output islot_t                      issue_islot_o,
    output logic                        issue_last_o,
    output logic                        piece_valid_o,
    input  logic                        piece_ready_i,
    output piece_t                      piece_o,
    output logic                        empty_o,
    output logic          [MaxCtas-1:0] cta_busy_o
);

  // Held instruction
  logic          held_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte offsets within a word are zero once the address check has passed
  global_instr_t held;
  /* verilator lint_on UNUSEDSIGNAL */
  gmask_t        remaining;
  lane_t         leader;
  line_t         leader_line;
  gmask_t        same_line;

  // Lanes on the leader's line
  always_comb begin
    leader = first_lane(remaining);
    leader_line = held.addr[leader][31:7];
    for (int lane = 0; lane < GroupLanes; lane++) begin
      same_line[lane] = remaining[lane] && held.addr[lane][31:7] == leader_line;
    end
  end

  // Issue handshake
  //
  // Issue waits only for a free queue entry at the start of the cycle, so the
  // L1's late piece_ready_i stays off issue_o.
  logic queue_full;
  logic held_free;

  assign issue_o = held_valid && !queue_full && remaining != '0;
  assign issue_islot_o = held.islot;
  assign issue_last_o = (remaining & ~same_line) == '0;
  assign held_free = !held_valid || (issue_o && issue_last_o);

  // Waiting instruction
  //
  // instr_ready_o is a flop, so the line compare stays off the input's
  // dispatch. An instruction that arrives while another is held waits here
  // and moves up when the held one gives up its last piece.
  logic          waiting_valid;
  global_instr_t waiting;
  logic          take;
  logic          load_held;
  global_instr_t held_next;

  assign instr_ready_o = !waiting_valid;
  assign take = instr_valid_i && !waiting_valid && instr_i.mask != '0;
  assign load_held = held_free && (waiting_valid || take);
  assign held_next = waiting_valid ? waiting : instr_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid    <= 1'b0;
      remaining     <= '0;
      waiting_valid <= 1'b0;
    end else begin
      if (load_held) begin
        held_valid <= 1'b1;
        remaining  <= held_next.mask;
      end else if (issue_o) begin
        remaining <= remaining & ~same_line;
        if (issue_last_o) held_valid <= 1'b0;
      end
      if (waiting_valid) begin
        if (held_free) waiting_valid <= 1'b0;
      end else if (take && !held_free) begin
        waiting_valid <= 1'b1;
      end
    end
  end

  // Held and waiting payloads, not reset
  always_ff @(posedge clk) begin
    if (load_held) held <= held_next;
    if (!waiting_valid) waiting <= instr_i;
  end

  // Piece queue
  localparam int unsigned QueueDepth = 2;

  typedef logic [$clog2(QueueDepth)-1:0] queue_index_t;

  typedef struct packed {
    logic                  store;
    logic                  last;
    islot_t                islot;
    cta_t                  cta;
    line_t                 line;
    logic [GroupLanes-1:0] lanes;
    offsets_t              offsets;
    glanes_t               data;
  } queued_piece_t;

  logic          [QueueDepth-1:0] queue_valid;
  queued_piece_t [QueueDepth-1:0] queue;
  queue_index_t                   write_index;
  queue_index_t                   read_index;
  queued_piece_t                  head;
  logic                           pop;

  assign queue_full = &queue_valid;
  assign head = queue[read_index];
  assign pop = queue_valid[read_index] && piece_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid <= '0;
      write_index <= '0;
      read_index  <= '0;
    end else begin
      if (issue_o) begin
        queue_valid[write_index] <= 1'b1;
        write_index <= write_index + 1'b1;
      end
      if (pop) begin
        queue_valid[read_index] <= 1'b0;
        read_index <= read_index + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_o) begin
      queue[write_index].lanes <= same_line;
      queue[write_index].line  <= leader_line;
      queue[write_index].store <= held.store;
      queue[write_index].last  <= issue_last_o;
      queue[write_index].islot <= held.islot;
      queue[write_index].cta   <= held.cta;
      queue[write_index].data  <= held.data;
      for (int lane = 0; lane < GroupLanes; lane++) begin
        queue[write_index].offsets[lane] <= held.addr[lane][6:2];
      end
    end
  end

  // Piece data
  always_comb begin
    piece_o.store = head.store;
    piece_o.last = head.last;
    piece_o.islot = head.islot;
    piece_o.cta = head.cta;
    piece_o.line = head.line;
    piece_o.lanes = head.lanes;
    piece_o.offsets = head.offsets;
    piece_o.data = '0;
    piece_o.strb = '0;
    if (head.store) begin
      for (int lane = 0; lane < GroupLanes; lane++) begin
        if (head.lanes[lane]) begin
          piece_o.data[head.offsets[lane]*WordBits+:WordBits] = head.data[lane];
          piece_o.strb[head.offsets[lane]*4+:4] = 4'hf;
        end
      end
    end
  end

  assign piece_valid_o = queue_valid[read_index];
  assign empty_o = !held_valid && !waiting_valid && queue_valid == '0;

  // Busy CTAs
  always_comb begin
    cta_busy_o = '0;
    if (held_valid) cta_busy_o[held.cta] = 1'b1;
    if (waiting_valid) cta_busy_o[waiting.cta] = 1'b1;
    for (int entry = 0; entry < QueueDepth; entry++) begin
      if (queue_valid[entry]) cta_busy_o[queue[entry].cta] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) issue_o |-> same_line != '0)
  else $error("gsc_lsu_coalesce: empty piece");
  assert property (@(posedge clk) disable iff (!rst_ni)
      piece_valid_o && !piece_ready_i |=> piece_valid_o && $stable(
      piece_o
  ))
  else $error("gsc_lsu_coalesce: piece withdrawn");
  assert property (@(posedge clk) disable iff (!rst_ni) held_valid |-> remaining != '0)
  else $error("gsc_lsu_coalesce: held instruction with no lane");
  assert property (@(posedge clk) disable iff (!rst_ni) waiting_valid |-> held_valid)
  else $error("gsc_lsu_coalesce: instruction waiting with none held");
  assert property (@(posedge clk) disable iff (!rst_ni) waiting_valid |-> waiting.mask != '0)
  else $error("gsc_lsu_coalesce: waiting instruction with no lane");
  assert property (@(posedge clk) disable iff (!rst_ni)
      waiting_valid && !held_free |=> waiting_valid && $stable(
      waiting
  ))
  else $error("gsc_lsu_coalesce: waiting instruction lost");
  assert property (@(posedge clk) disable iff (!rst_ni) issue_o |-> !queue_valid[write_index])
  else $error("gsc_lsu_coalesce: piece written over a queued one");
  assert property (@(posedge clk) disable iff (!rst_ni)
      (read_index == write_index) == (queue_valid == '0 || queue_full))
  else $error("gsc_lsu_coalesce: queue pointers out of step with its entries");
  assert property (@(posedge clk) disable iff (!rst_ni) queue_valid != '0 |-> piece_valid_o)
  else $error("gsc_lsu_coalesce: queued piece behind an empty head");
  assert property (@(posedge clk) disable iff (!rst_ni)
      issue_o && !pop |=> queue_valid != '0 && piece_valid_o)
  else $error("gsc_lsu_coalesce: issued piece missing from the queue");
`endif

endmodule
