// Error log of the RAS block, with per-class counters and the record FIFO.
// All events of a cycle move their counters and are written to the FIFO
// together. Records with irq set may take any free entry and count as
// overflow when none is left. The others are kept only while more than four
// entries stay free, and otherwise only their counters move.
module gsc_ras_log
  import gsc_pkg::*;
#(
    parameter int unsigned NumErrSources = 26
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
  localparam int unsigned RankBits = $clog2(NumErrSources + 1);

  typedef struct packed {
    logic irq;
    logic [15:0] stamp;
    err_rec_t rec;
  } entry_t;

  // Class to counter and interrupt
  function automatic logic [2:0] counter_index(err_class_e cls);
    unique case (cls)
      ErrRfCorrected: return 3'd0;
      ErrRfUncorrected, ErrRfUnconsumed: return 3'd1;
      ErrSmemCorrected, ErrRetCorrected: return 3'd2;
      ErrSmemUncorrected, ErrRetUncorrected: return 3'd3;
      ErrIcacheParity: return 3'd4;
      ErrL1Parity: return 3'd5;
      ErrAxiRead, ErrAxiWrite, ErrAxiFill, ErrAxiStall: return 3'd6;
      default: return 3'd7;
    endcase
  endfunction

  function automatic logic [2:0] irq_index(err_class_e cls);
    unique case (cls)
      ErrRfUncorrected, ErrSmemUncorrected, ErrRetUncorrected, ErrRfUnconsumed, ErrTableParity:
      return 3'(IrqKill);
      ErrWatchdog, ErrAxiStall: return 3'(IrqWatchdog);
      ErrBarrier: return 3'(IrqBarrier);
      ErrLaunch: return 3'(IrqLaunch);
      default: return 3'(IrqFault);
    endcase
  endfunction

  // Input register and ranks
  //
  // We count the ranks ahead of the register because the serial count over
  // all sources, followed by the slot decode, did not fit one cycle.
  logic [NumErrSources-1:0] event_valid;
  err_evt_t [NumErrSources-1:0] event_q;
  logic [NumErrSources-1:0][4:0] rank;
  logic [NumErrSources-1:0][4:0] rank_q;
  logic [4:0] urgent_total;
  logic [4:0] urgent_total_q;

  logic [NumErrSources-1:0] urgent_in;
  logic [NumErrSources-1:0] plain_in;

  // Rank among the sources below
  always_comb begin
    for (int i = 0; i < NumErrSources; i++) begin
      urgent_in[i] = err_i[i].valid && err_i[i].irq;
      plain_in[i]  = err_i[i].valid && !err_i[i].irq;
    end
    for (int i = 0; i < NumErrSources; i++) begin
      automatic logic [NumErrSources-1:0] below = (NumErrSources'(1) << i) - NumErrSources'(1);
      rank[i] = err_i[i].irq ? 5'($countones(urgent_in & below)) : 5'($countones(plain_in & below));
    end
    urgent_total = 5'($countones(urgent_in));
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid <= '0;
      rank_q <= '0;
      urgent_total_q <= '0;
    end else begin
      for (int i = 0; i < NumErrSources; i++) event_valid[i] <= err_i[i].valid;
      rank_q <= rank;
      urgent_total_q <= urgent_total;
    end
  end

  always_ff @(posedge clk) begin
    event_q <= err_i;
  end

  // Slot assignment
  logic [4:0] count;
  logic [3:0] write_ptr;
  logic [3:0] read_ptr;
  logic [4:0] free_now;
  logic [NumErrSources-1:0] urgent;
  logic [NumErrSources-1:0] plain;
  logic [NumErrSources-1:0] accept;
  logic [NumErrSources-1:0][4:0] offset;
  logic [4:0] urgent_taken;
  logic [4:0] plain_room;
  logic [4:0] accepted;
  logic [RankBits-1:0] dropped;

  assign free_now = 5'(Depth) - count;
  assign urgent_taken = (urgent_total_q < free_now) ? urgent_total_q : free_now;
  assign plain_room = free_now - urgent_taken;

  always_comb begin
    for (int i = 0; i < NumErrSources; i++) begin
      urgent[i] = event_valid[i] && event_q[i].irq;
      plain[i]  = event_valid[i] && !event_q[i].irq;
      accept[i] = 1'b0;
      offset[i] = rank_q[i];
      if (urgent[i]) accept[i] = rank_q[i] < free_now;
      if (plain[i]) begin
        accept[i] = 6'(rank_q[i]) + 6'(FreeReserve) < 6'(plain_room);
        offset[i] = urgent_taken + rank_q[i];
      end
    end

    accepted = 5'($countones(accept));
    dropped  = RankBits'($countones(urgent & ~accept));
  end

  // Counters and interrupt bits
  logic [7:0][RankBits-1:0] class_hits;
  logic [5:0] irq_hits;

  always_comb begin
    class_hits = '0;
    irq_hits   = '0;
    for (int i = 0; i < NumErrSources; i++) begin
      if (event_valid[i]) begin
        class_hits[counter_index(event_q[i].rec.cls)] =
            class_hits[counter_index(event_q[i].rec.cls)] + RankBits'(1);
        if (event_q[i].irq) irq_hits[irq_index(event_q[i].rec.cls)] = 1'b1;
      end
    end
    if (dropped != '0) irq_hits[IrqOverflow] = 1'b1;
  end

  // FIFO storage
  entry_t [Depth-1:0] entries;
  logic [15:0] stamp;
  logic pop;

  assign pop = pop_i && count != '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count <= '0;
      write_ptr <= '0;
      read_ptr <= '0;
      counter_o <= '0;
      overflow_o <= '0;
      irq_set_o <= '0;
      stamp <= '0;
    end else begin
      stamp <= stamp + 16'd1;
      count <= count + accepted - 5'(pop);
      write_ptr <= write_ptr + accepted[3:0];
      if (pop) read_ptr <= read_ptr + 4'd1;
      for (int k = 0; k < 8; k++) counter_o[k] <= counter_o[k] + 32'(class_hits[k]);
      if (17'(overflow_o) + 17'(dropped) > 17'hffff) overflow_o <= '1;
      else overflow_o <= overflow_o + 16'(dropped);
      irq_set_o <= irq_hits;
    end
  end

  // Record write
  always_ff @(posedge clk) begin
    for (int i = 0; i < NumErrSources; i++) begin
      if (accept[i]) begin
        entries[write_ptr+offset[i][3:0]] <= '{
            irq: event_q[i].irq,
            stamp: stamp,
            rec: event_q[i].rec
        };
      end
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
  // The checks sample rst_ni through disable iff, which the lint counts as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_ni) count <= 5'(Depth))
  else $error("gsc_ras_log: record count above depth");
  assert property (@(posedge clk) disable iff (!rst_ni) 6'(count) + 6'(accepted) <= 6'(Depth))
  else $error("gsc_ras_log: more records written than entries free");
  assert property (@(posedge clk) disable iff (!rst_ni) count != '0 |-> !$isunknown(head_o))
  else $error("gsc_ras_log: unknown head record");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
