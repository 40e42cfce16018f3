// The error log keeps the class counters, a holding register for each source
// and the 16-entry record FIFO. At most two records a cycle move from the
// holding registers into the FIFO, interrupting ones first and round robin
// within each kind. Counters and interrupt bits move when the event arrives.
module gsc_ras_log
  import gsc_pkg::*;
#(
    parameter int unsigned NumErrSources =
        8 + FetchErrSources + 2 * MaxSlices + NumBanks * MaxSlices + AxiChannels
) (
    input  logic                               clk,
    input  logic                               rst_ni,
    input  err_evt_t [NumErrSources-1:0]       err_i,
    input  logic                               pop_i,
    output logic     [              7:0][31:0] counter_o,
    output logic     [              3:0][31:0] head_o,
    output logic     [              4:0]       count_o,
    output logic     [             15:0]       overflow_o,
    output logic     [              5:0]       irq_set_o
);

  localparam int unsigned Depth = 16;
  localparam int unsigned FreeReserve = 4;
  localparam int unsigned NumCounters = 8;
  localparam int unsigned NumIrqBits = 6;
  localparam int unsigned HitBits = $clog2(NumErrSources + 1);

  typedef logic [NumErrSources-1:0] source_vec_t;

  typedef struct packed {
    logic irq;
    logic [15:0] stamp;
    err_rec_t rec;
  } entry_t;

  // Class to counter
  function automatic logic [NumCounters-1:0] counter_of(err_class_e cls);
    logic [2:0] index;
    unique case (cls)
      ErrRfCorrected: index = 3'd0;
      ErrRfUncorrected, ErrRfUnconsumed: index = 3'd1;
      ErrSmemCorrected, ErrRetCorrected, ErrLineCorrected, ErrTargetCorrected, ErrWdataCorrected:
      index = 3'd2;
      ErrSmemUncorrected, ErrRetUncorrected, ErrTargetUncorrected, ErrWdataUncorrected:
      index = 3'd3;
      ErrIcacheParity: index = 3'd4;
      ErrL1Parity, ErrLineUncorrected: index = 3'd5;
      ErrAxiRead, ErrAxiWrite, ErrAxiFill, ErrAxiStall: index = 3'd6;
      default: index = 3'd7;
    endcase
    return NumCounters'(1) << index;
  endfunction

  // Class to interrupt bit
  function automatic logic [NumIrqBits-1:0] irq_of(err_class_e cls);
    unique case (cls)
      ErrRfUncorrected,
      ErrSmemUncorrected,
      ErrRetUncorrected,
      ErrTableParity,
      ErrTargetUncorrected,
      ErrWdataUncorrected:
      return NumIrqBits'(1) << IrqKill;
      ErrAxiRead, ErrAxiWrite, ErrAxiFill, ErrMisaligned, ErrSmemRange, ErrInvalidOp:
      return NumIrqBits'(1) << IrqFault;
      ErrWatchdog, ErrAxiStall: return NumIrqBits'(1) << IrqWatchdog;
      ErrBarrier: return NumIrqBits'(1) << IrqBarrier;
      ErrLaunch: return NumIrqBits'(1) << IrqLaunch;
      default: return '0;
    endcase
  endfunction

  // Prefix OR upward
  function automatic source_vec_t at_or_above(source_vec_t bits);
    source_vec_t spread;
    spread = bits;
    for (int step = 1; step < NumErrSources; step = 2 * step) spread = spread | (spread << step);
    return spread;
  endfunction

  // First requester by prefix OR
  function automatic source_vec_t first_from(source_vec_t request, source_vec_t upper);
    source_vec_t above;
    source_vec_t pick;
    above = request & upper;
    pick  = (above != '0) ? above : request;
    return pick & ~(at_or_above(pick) << 1);
  endfunction

  // Input register
  source_vec_t event_valid;
  err_evt_t [NumErrSources-1:0] event_q;
  logic [NumErrSources-1:0][NumCounters-1:0] event_counter;
  logic [NumErrSources-1:0][NumIrqBits-1:0] event_irq;
  logic [15:0] stamp;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid <= '0;
      event_counter <= '0;
      event_irq <= '0;
    end else begin
      for (int i = 0; i < NumErrSources; i++) begin
        event_valid[i] <= err_i[i].valid;
        event_counter[i] <= err_i[i].valid ? counter_of(err_i[i].rec.cls) : '0;
        event_irq[i] <= (err_i[i].valid && err_i[i].irq) ? irq_of(err_i[i].rec.cls) : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    event_q <= err_i;
  end

  // Holding registers
  source_vec_t hold_valid;
  entry_t [NumErrSources-1:0] hold;
  source_vec_t urgent_wait;
  source_vec_t plain_wait;
  source_vec_t moving;
  source_vec_t keep;
  source_vec_t dropped;
  source_vec_t drop_candidates;

  always_comb begin
    for (int i = 0; i < NumErrSources; i++) begin
      urgent_wait[i] = hold_valid[i] && hold[i].irq;
      plain_wait[i]  = hold_valid[i] && !hold[i].irq;
    end
  end

  // Discard and drop
  assign keep = urgent_wait & ~moving;

  always_comb begin
    for (int i = 0; i < NumErrSources; i++) begin
      drop_candidates[i] = event_valid[i] && event_q[i].irq && urgent_wait[i];
      dropped[i] = drop_candidates[i] && !moving[i];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid <= '0;
    end else begin
      hold_valid <= (hold_valid & ~moving) | (event_valid & ~keep);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumErrSources; i++) begin
      if (event_valid[i] && !keep[i]) begin
        hold[i] <= '{irq: event_q[i].irq, stamp: stamp, rec: event_q[i].rec};
      end
    end
  end

  // Round-robin picks per kind
  source_vec_t urgent_upper;
  source_vec_t plain_upper;
  source_vec_t urgent_first;
  source_vec_t urgent_second;
  source_vec_t plain_first;
  source_vec_t plain_second;

  assign urgent_first  = first_from(urgent_wait, urgent_upper);
  assign urgent_second = first_from(urgent_wait & ~urgent_first, urgent_upper);
  assign plain_first   = first_from(plain_wait, plain_upper);
  assign plain_second  = first_from(plain_wait & ~plain_first, plain_upper);

  // The room checks for the moves use the count before this cycle's pop, so
  // that they come straight from flops.
  logic [4:0] count;
  logic urgent_move_first;
  logic urgent_move_second;
  logic plain_move_first;
  logic plain_move_second;
  logic [1:0] slot_valid;
  source_vec_t [1:0] slot_select;
  entry_t [1:0] slot_entry;
  logic [1:0] moves;

  always_comb begin
    urgent_move_first = urgent_first != '0 && count < 5'(Depth);
    urgent_move_second = urgent_second != '0 && count < 5'(Depth - 1);
    plain_move_first = plain_first != '0 && !urgent_move_second &&
        (urgent_move_first ? count < 5'(Depth - FreeReserve - 1) :
                             count < 5'(Depth - FreeReserve));
    plain_move_second = plain_second != '0 && !urgent_move_first &&
        count < 5'(Depth - FreeReserve - 1);

    slot_valid[0] = urgent_move_first || plain_move_first;
    slot_valid[1] = urgent_move_second || (urgent_move_first && plain_move_first) ||
        plain_move_second;
    slot_select[0] = urgent_move_first ? urgent_first : plain_move_first ? plain_first : '0;
    if (urgent_move_second) slot_select[1] = urgent_second;
    else if (urgent_move_first) slot_select[1] = plain_move_first ? plain_first : '0;
    else slot_select[1] = plain_move_second ? plain_second : '0;

    moving = slot_select[0] | slot_select[1];
    moves  = 2'(slot_valid[0]) + 2'(slot_valid[1]);
  end

  always_comb begin
    slot_entry = '0;
    for (int k = 0; k < 2; k++) begin
      for (int i = 0; i < NumErrSources; i++) begin
        if (slot_select[k][i]) slot_entry[k] = slot_entry[k] | hold[i];
      end
    end
  end

  // Round-robin pointers
  source_vec_t urgent_after_first;
  source_vec_t urgent_after_second;
  source_vec_t plain_after_first;
  source_vec_t plain_after_second;

  assign urgent_after_first  = at_or_above(urgent_first) << 1;
  assign urgent_after_second = at_or_above(urgent_second) << 1;
  assign plain_after_first   = at_or_above(plain_first) << 1;
  assign plain_after_second  = at_or_above(plain_second) << 1;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      urgent_upper <= '1;
      plain_upper  <= '1;
    end else begin
      if (urgent_move_first) begin
        urgent_upper <= urgent_move_second ? urgent_after_second : urgent_after_first;
      end
      if (plain_move_first) plain_upper <= plain_move_second ? plain_after_second : plain_after_first;
    end
  end

  // Counters and interrupt bits
  logic [NumCounters-1:0][HitBits-1:0] class_hits;
  logic [NumIrqBits-1:0] irq_hits;
  logic [HitBits-1:0] dropped_count;
  logic [HitBits-1:0] dropped_count_q;

  always_comb begin
    class_hits = '0;
    irq_hits   = '0;
    for (int i = 0; i < NumErrSources; i++) begin
      for (int k = 0; k < NumCounters; k++) begin
        class_hits[k] = class_hits[k] + HitBits'(event_counter[i][k]);
      end
      irq_hits = irq_hits | event_irq[i];
    end
    if (dropped != '0) irq_hits[IrqOverflow] = 1'b1;
    // We count the drops before the moves, which take off at most one source
    // each.
    dropped_count = HitBits'($countones(drop_candidates)) -
        HitBits'((drop_candidates & slot_select[0]) != '0) -
        HitBits'((drop_candidates & slot_select[1]) != '0);
  end

  // The FIFO count adds the dropped count a cycle late, to keep its adder off
  // the move decision.
  logic [3:0] write_ptr;
  logic [3:0] read_ptr;
  logic pop;

  assign pop = pop_i && count != '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count <= '0;
      write_ptr <= '0;
      read_ptr <= '0;
      counter_o <= '0;
      overflow_o <= '0;
      dropped_count_q <= '0;
      irq_set_o <= '0;
      stamp <= '0;
    end else begin
      stamp <= stamp + 16'd1;
      count <= count + 5'(moves) - 5'(pop);
      write_ptr <= write_ptr + 4'(moves);
      if (pop) read_ptr <= read_ptr + 4'd1;
      for (int k = 0; k < NumCounters; k++) counter_o[k] <= counter_o[k] + 32'(class_hits[k]);
      dropped_count_q <= dropped_count;
      if (17'(overflow_o) + 17'(dropped_count_q) > 17'hffff) overflow_o <= '1;
      else overflow_o <= overflow_o + 16'(dropped_count_q);
      irq_set_o <= irq_hits;
    end
  end

  // FIFO entries, two writers each
  entry_t [Depth-1:0] entries;
  logic [3:0] second_ptr;

  assign second_ptr = write_ptr + 4'd1;

  always_ff @(posedge clk) begin
    for (int e = 0; e < Depth; e++) begin
      if (slot_valid[0] && write_ptr == 4'(e)) entries[e] <= slot_entry[0];
      else if (slot_valid[1] && second_ptr == 4'(e)) entries[e] <= slot_entry[1];
    end
  end

  // Head record as four words
  entry_t head;

  always_comb begin
    head   = entries[read_ptr];
    head_o = '0;
    if (count != '0) begin
      head_o[0] = {
        2'b00,
        head.rec.cls,
        head.rec.warp,
        head.rec.cta,
        head.rec.lane,
        head.rec.syndrome,
        head.rec.resp
      };
      head_o[1] = head.rec.pc;
      head_o[2] = head.rec.addr;
      head_o[3] = {head.irq, 15'b0, head.stamp};
    end
  end

  assign count_o = count;

`ifndef SYNTHESIS
  // The checks sample rst_ni through disable iff, which the lint counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_ni) count <= 5'(Depth))
  else $error("gsc_ras_log: record count above depth");
  assert property (@(posedge clk) disable iff (!rst_ni) 6'(count) + 6'(moves) <= 6'(Depth))
  else $error("gsc_ras_log: more records moved than entries free");
  assert property (@(posedge clk) disable iff (!rst_ni) $countones(
      moving
  ) == int'(moves) && moves <= 2'd2)
  else $error("gsc_ras_log: more than two records moved in a cycle");
  assert property (@(posedge clk) disable iff (!rst_ni) int'(dropped_count) == $countones(dropped))
  else $error("gsc_ras_log: dropped count differs from the dropped records");
  assert property (@(posedge clk) disable iff (!rst_ni) (moving & ~hold_valid) == '0)
  else $error("gsc_ras_log: empty holding register moved");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   (moving & plain_wait) != '0 |-> (urgent_wait & ~moving) == '0)
  else $error("gsc_ras_log: record moved ahead of a waiting interrupting record");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   (moving & plain_wait) != '0 |-> 6'(count) + 6'(moves) <= 6'(Depth - FreeReserve))
  else $error("gsc_ras_log: record without interrupt took a reserved entry");
  assert property (@(posedge clk) disable iff (!rst_ni) slot_valid[1] |-> slot_valid[0])
  else $error("gsc_ras_log: second slot used alone");
  assert property (@(posedge clk) disable iff (!rst_ni) count == $past(count + 5'(moves) - 5'(pop)))
  else $error("gsc_ras_log: record count lost a move or a pop");
  assert property (@(posedge clk) disable iff (!rst_ni) slot_valid[0] |=> entries[$past(
      write_ptr
  )] == $past(
      slot_entry[0]
  ))
  else $error("gsc_ras_log: moved record not in its entry");
  assert property (@(posedge clk) disable iff (!rst_ni) slot_valid[1] |=> entries[$past(
      second_ptr
  )] == $past(
      slot_entry[1]
  ))
  else $error("gsc_ras_log: second moved record not in its entry");
  assert property (@(posedge clk) disable iff (!rst_ni) count != '0 |-> !$isunknown(head_o))
  else $error("gsc_ras_log: unknown head record");

  // Holding register checks
  for (genvar i = 0; i < NumErrSources; i++) begin : g_hold_checks
    assert property (@(posedge clk) disable iff (!rst_ni)
                     hold_valid[i] && !moving[i] && !event_valid[i] |=>
                     hold_valid[i] && hold[i] == $past(
        hold[i]
    ))
    else $error("gsc_ras_log: waiting record of source %0d lost", i);
    assert property (@(posedge clk) disable iff (!rst_ni) keep[i] |=>
                     hold_valid[i] && hold[i] == $past(
        hold[i]
    ))
    else $error("gsc_ras_log: waiting interrupting record of source %0d replaced", i);
    assert property (@(posedge clk) disable iff (!rst_ni) event_valid[i] && !keep[i] |=>
                     hold_valid[i] && hold[i].rec == $past(
        event_q[i].rec
    ) && hold[i].irq == $past(
        event_q[i].irq
    ))
    else $error("gsc_ras_log: record of source %0d not taken", i);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
