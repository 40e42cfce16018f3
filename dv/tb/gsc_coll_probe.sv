// Bank and collector counters of one slice, printed at the end of a run with +coll_probe
module gsc_coll_probe #(
    parameter int unsigned Slice = 0,
    parameter int unsigned Colls = 8,
    parameter int unsigned NumBanks = 4,
    parameter int unsigned CountBits = 4
) (
    input logic                                       clk,
    input logic                                       rst_ni,
    input logic                                       issue_take_i,
    input logic       [   Colls-1:0]                  busy_i,
    input logic       [   Colls-1:0][            2:0] pending_i,
    input logic       [   Colls-1:0][            2:0] waiting_i,
    input logic       [   Colls-1:0][            2:0] arrived_i,
    input logic       [   Colls-1:0][            2:0][1:0] src_bank_i,
    input logic       [   Colls-1:0]                  ready_i,
    input logic       [   Colls-1:0]                  ord_ready_i,
    input logic       [   Colls-1:0]                  int_cand_i,
    input logic       [   Colls-1:0]                  fma_cand_i,
    input logic       [   Colls-1:0]                  sfu_cand_i,
    input logic       [   Colls-1:0]                  release_i,
    input logic       [NumBanks-1:0][            1:0] rf_op_i,
    input logic       [NumBanks-1:0][CountBits-1:0] wq_count_i,
    input logic       [NumBanks-1:0]                  scrub_push_i
);

  typedef longint unsigned count_t;

  // Bank operation codes of the register file
  localparam logic [1:0] OpIdle = 2'd0;
  localparam logic [1:0] OpRead = 2'd1;
  localparam logic [1:0] OpWrite = 2'd2;
  localparam logic [1:0] OpScrub = 2'd3;

  count_t cycles;
  count_t issues;
  count_t full_cycles;
  count_t busy_sum;
  count_t state_reading;
  count_t state_write_slot;
  count_t state_pipe;
  count_t state_ordered;
  count_t state_other;
  count_t full_ordered[Colls+1];
  count_t reads[NumBanks];
  count_t writes[NumBanks];
  count_t scrubs[NumBanks];
  count_t scrub_pushes[NumBanks];
  count_t idle_waited[NumBanks];
  count_t locked_waited[NumBanks];
  count_t write_waited[NumBanks];
  count_t write_lost_to_read[NumBanks];
  count_t queue_sum[NumBanks];
  count_t reads_per_bank_sum[NumBanks];

  logic [NumBanks-1:0] wanted_q;
  logic [NumBanks-1:0] write_wanted_q;
  logic [NumBanks-1:0] locked;
  logic [NumBanks-1:0] wanted;
  int unsigned readers[NumBanks];

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      readers[bank] = 0;
      for (int coll = 0; coll < Colls; coll++) begin
        for (int src = 0; src < 3; src++) begin
          if (pending_i[coll][src] && src_bank_i[coll][src] == 2'(bank)) readers[bank]++;
        end
      end
      wanted[bank] = readers[bank] != 0;
    end
  end

  // The grant of cycle t shows on the command in cycle t+1, and the bank is
  // locked in the cycles after a partial write or a scrub
  logic [NumBanks-1:0][1:0] lock_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wanted_q <= '0;
      write_wanted_q <= '0;
      lock_q <= '0;
    end else begin
      wanted_q <= wanted;
      for (int bank = 0; bank < NumBanks; bank++) begin
        write_wanted_q[bank] <= wq_count_i[bank] != '0;
        if (rf_op_i[bank] == OpScrub) lock_q[bank] <= 2'd2;
        else if (lock_q[bank] != '0) lock_q[bank] <= lock_q[bank] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles <= 0;
      issues <= 0;
      full_cycles <= 0;
      busy_sum <= 0;
      state_reading <= 0;
      state_write_slot <= 0;
      state_pipe <= 0;
      state_ordered <= 0;
      state_other <= 0;
      for (int held = 0; held <= Colls; held++) full_ordered[held] <= 0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        reads[bank] <= 0;
        writes[bank] <= 0;
        scrubs[bank] <= 0;
        scrub_pushes[bank] <= 0;
        idle_waited[bank] <= 0;
        locked_waited[bank] <= 0;
        write_waited[bank] <= 0;
        write_lost_to_read[bank] <= 0;
        queue_sum[bank] <= 0;
        reads_per_bank_sum[bank] <= 0;
      end
    end else begin
      cycles <= cycles + 1;
      issues <= issues + count_t'(issue_take_i);
      full_cycles <= full_cycles + count_t'(&busy_i);
      busy_sum <= busy_sum + count_t'($countones(busy_i));

      if (&busy_i) full_ordered[$countones(busy_i & ord_ready_i)] <= full_ordered[$countones(busy_i & ord_ready_i)] + 1;

      // Collector states
      for (int coll = 0; coll < Colls; coll++) begin
        if (busy_i[coll]) begin
          if (|(waiting_i[coll] & ~arrived_i[coll])) state_reading <= state_reading + 1;
          else if (ord_ready_i[coll]) state_ordered <= state_ordered + 1;
          else if (ready_i[coll] && !(int_cand_i[coll] | fma_cand_i[coll] | sfu_cand_i[coll]))
            state_write_slot <= state_write_slot + 1;
          else if (ready_i[coll] && !release_i[coll]) state_pipe <= state_pipe + 1;
          else if (!ready_i[coll]) state_other <= state_other + 1;
        end
      end

      // Bank use
      for (int bank = 0; bank < NumBanks; bank++) begin
        reads[bank] <= reads[bank] + count_t'(rf_op_i[bank] == OpRead);
        writes[bank] <= writes[bank] + count_t'(rf_op_i[bank] == OpWrite);
        scrubs[bank] <= scrubs[bank] + count_t'(rf_op_i[bank] == OpScrub);
        scrub_pushes[bank] <= scrub_pushes[bank] + count_t'(scrub_push_i[bank]);
        queue_sum[bank] <= queue_sum[bank] + count_t'(wq_count_i[bank]);
        reads_per_bank_sum[bank] <= reads_per_bank_sum[bank] + count_t'(readers[bank]);
        if (wanted_q[bank] && rf_op_i[bank] == OpIdle) begin
          if (lock_q[bank] != '0) locked_waited[bank] <= locked_waited[bank] + 1;
          else idle_waited[bank] <= idle_waited[bank] + 1;
        end
        if (write_wanted_q[bank] && rf_op_i[bank] != OpWrite) begin
          write_waited[bank] <= write_waited[bank] + 1;
          if (rf_op_i[bank] == OpRead) write_lost_to_read[bank] <= write_lost_to_read[bank] + 1;
        end
      end
    end
  end

  final begin
    if ($test$plusargs("coll_probe") && cycles != 0) begin
      $display("coll_probe slice %0d: %0d cycles, %0d issues, all collectors busy %0d, mean occupancy %0.2f",
               Slice, cycles, issues, full_cycles, real'(busy_sum) / real'(cycles));
      $display("coll_probe slice %0d: collector cycles reading %0d, write slot %0d, pipe %0d, ordered %0d, dropped %0d",
               Slice, state_reading, state_write_slot, state_pipe, state_ordered, state_other);
      for (int held = 0; held <= Colls; held++) begin
        if (full_ordered[held] != 0)
          $display("coll_probe slice %0d: all busy with %0d waiting for the ordered path: %0d cycles", Slice, held,
                   full_ordered[held]);
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        $display("coll_probe slice %0d bank %0d: reads %0d, writes %0d, scrubs %0d (queued %0d)",
                 Slice, bank, reads[bank], writes[bank], scrubs[bank], scrub_pushes[bank]);
        $display("coll_probe slice %0d bank %0d: idle with a reader %0d, locked with a reader %0d, write waited %0d (behind a read %0d)",
                 Slice, bank, idle_waited[bank], locked_waited[bank], write_waited[bank], write_lost_to_read[bank]);
        $display("coll_probe slice %0d bank %0d: mean queue %0.2f, mean pending reads %0.2f", Slice, bank,
                 real'(queue_sum[bank]) / real'(cycles), real'(reads_per_bank_sum[bank]) / real'(cycles));
      end
    end
  end

endmodule

bind gsc_collector gsc_coll_probe #(
    .Slice(Slice),
    .Colls    (Cfg.num_collectors),
    .NumBanks (4),
    .CountBits($bits(wq_count_i) / 4)
) u_coll_probe (
    .clk         (clk),
    .rst_ni      (rst_ni),
    .issue_take_i(issue_take),
    .busy_i      (busy_q),
    .pending_i   (pending_q),
    .waiting_i   (waiting_q),
    .arrived_i   (arrived),
    .src_bank_i  (src_bank_q),
    .ready_i     (ready),
    .ord_ready_i (ord_ready),
    .int_cand_i  (int_cand),
    .fma_cand_i  (fma_cand),
    .sfu_cand_i  (sfu_cand),
    .release_i   (release_coll),
    .rf_op_i     ({rf_cmd_o[3].op, rf_cmd_o[2].op, rf_cmd_o[1].op, rf_cmd_o[0].op}),
    .wq_count_i  (wq_count_i),
    .scrub_push_i(scrub_push)
);
