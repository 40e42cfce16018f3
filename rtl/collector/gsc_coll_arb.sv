// Bank arbiter of one slice. Every cycle each bank grants one access: the
// oldest collector's pending read, the head of its write queue or a queued
// scrub. A nearly full write queue goes first and a scrub waits behind reads
// until it has aged, but a read that has waited ReadAgeLimit cycles beats both.
module gsc_coll_arb
  import gsc_pkg::*;
  import gsc_rf_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    localparam int unsigned Colls = Cfg.num_collectors,
    localparam int unsigned CollBits = $clog2(Colls)
) (
    input  logic                                    clk,
    input  logic                                    rst_ni,
    input  logic    [   Colls-1:0][            2:0] req_i,
    input  bank_t   [   Colls-1:0][            2:0] req_bank_i,
    input  row_t    [   Colls-1:0][            2:0] req_row_i,
    input  logic    [   Colls-1:0][      Colls-1:0] older_i,
    input  logic    [NumBanks-1:0][WqCountBits-1:0] wq_count_i,
    input  logic    [NumBanks-1:0]                  wq_head_partial_i,
    input  logic    [NumBanks-1:0]                  scrub_push_i,
    input  row_t    [NumBanks-1:0]                  scrub_row_i,
    output logic    [NumBanks-1:0]                  gnt_valid_o,
    output logic    [NumBanks-1:0][   CollBits-1:0] gnt_coll_o,
    output logic    [NumBanks-1:0][            1:0] gnt_src_o,
    output rf_cmd_t [NumBanks-1:0]                  rf_cmd_o,
    output logic                                    busy_o
);

  localparam int unsigned AgeBits = $clog2(ScrubAgeLimit + 1);
  localparam int unsigned ReadAgeBits = $clog2(ReadAgeLimit + 1);

  rf_cmd_t [NumBanks-1:0] cmd_q;
  logic [NumBanks-1:0][1:0] block_q;
  logic [NumBanks-1:0] rewrite_q;
  logic [NumBanks-1:0] scrub_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  // We drop a scrub that finds its queue full, because the next read of the
  // row finds the error again.
  logic [NumBanks-1:0] scrub_ready;
  logic [NumBanks-1:0][$clog2(ScrubDepth+1)-1:0] scrub_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Source codes run from 0 to 2, and 3 never occurs.
  function automatic row_t source_row(row_t [2:0] rows, logic [1:0] src);
    case (src)
      2'd1: return rows[1];
      2'd2: return rows[2];
      default: return rows[0];
    endcase
  endfunction

  // Per-bank grant
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic [Colls-1:0] bank_req;
    logic [Colls-1:0] winner;
    logic [Colls-1:0][1:0] winner_src;
    logic read_valid;
    logic [CollBits-1:0] read_coll;
    logic [1:0] read_src;

    logic read_starved;
    logic [ReadAgeBits-1:0] read_age_q;
    logic write_ok;
    logic write_urgent;
    logic scrub_aged;
    logic scrub_pop;
    row_t scrub_head;
    logic [AgeBits-1:0] scrub_age_q;
    logic [AgeBits-1:0] write_age_q;
    rf_op_e grant_op;

    // Oldest reader of this bank
    always_comb begin
      for (int coll = 0; coll < Colls; coll++) begin
        bank_req[coll]   = 1'b0;
        winner_src[coll] = 2'd0;
        for (int src = 2; src >= 0; src--) begin
          if (req_i[coll][src] && req_bank_i[coll][src] == bank_t'(bank)) begin
            bank_req[coll]   = 1'b1;
            winner_src[coll] = 2'(src);
          end
        end
      end

      for (int coll = 0; coll < Colls; coll++) begin
        winner[coll] = bank_req[coll];
        for (int other = 0; other < Colls; other++) begin
          if (other != coll && bank_req[other] && older_i[other][coll]) winner[coll] = 1'b0;
        end
      end

      read_valid = 1'b0;
      read_coll  = '0;
      read_src   = '0;
      for (int coll = Colls - 1; coll >= 0; coll--) begin
        if (winner[coll]) begin
          read_valid = 1'b1;
          read_coll  = CollBits'(coll);
          read_src   = winner_src[coll];
        end
      end
    end

    // Scrub queue
    gsc_fifo #(
        .T    (row_t),
        .Depth(ScrubDepth)
    ) u_scrub (
        .clk         (clk),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(scrub_push_i[bank]),
        .push_ready_o(scrub_ready[bank]),
        .push_data_i (scrub_row_i[bank]),
        .pop_valid_o (scrub_valid[bank]),
        .pop_ready_i (scrub_pop),
        .pop_data_o  (scrub_head),
        .count_o     (scrub_count[bank])
    );

    // Scrub aging
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        scrub_age_q <= '0;
      end else if (scrub_pop || !scrub_valid[bank]) begin
        scrub_age_q <= '0;
      end else if (!scrub_aged) begin
        scrub_age_q <= scrub_age_q + 1'b1;
      end
    end

    assign scrub_aged = (scrub_age_q == AgeBits'(ScrubAgeLimit));

    // We never grant a write twice in a row, because the queue head and count
    // move only when the bank executes the first one.
    assign write_ok = (wq_count_i[bank] != '0) && (cmd_q[bank].op != RfWrite);
    assign write_urgent = (wq_count_i[bank] > WqCountBits'(WqUrgent))
                        || (write_age_q >= AgeBits'(WriteAgeLimit));

    // Write aging
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        write_age_q <= '0;
      end else if (grant_op == RfWrite || wq_count_i[bank] == '0) begin
        write_age_q <= '0;
      end else if (write_age_q < AgeBits'(WriteAgeLimit)) begin
        write_age_q <= write_age_q + 1'b1;
      end
    end

    // The oldest read ages while the bank grants something else, because a
    // stream of partial writes above half full would otherwise hold the bank.
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        read_age_q <= '0;
      end else if (grant_op == RfRead || !read_valid) begin
        read_age_q <= '0;
      end else if (!read_starved) begin
        read_age_q <= read_age_q + 1'b1;
      end
    end

    assign read_starved = (read_age_q == ReadAgeBits'(ReadAgeLimit));

    // Grant priority
    always_comb begin
      grant_op = RfIdle;
      if (block_q[bank] != '0) grant_op = RfIdle;
      else if (read_valid && read_starved) grant_op = RfRead;
      else if (write_ok && write_urgent) grant_op = RfWrite;
      else if (scrub_valid[bank] && scrub_aged) grant_op = RfScrub;
      else if (read_valid) grant_op = RfRead;
      else if (write_ok) grant_op = RfWrite;
      else if (scrub_valid[bank]) grant_op = RfScrub;
    end

    assign scrub_pop = (grant_op == RfScrub);
    assign gnt_valid_o[bank] = (grant_op == RfRead);
    assign gnt_coll_o[bank] = read_coll;
    assign gnt_src_o[bank] = read_src;

    // Registered command and hold
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        cmd_q[bank]     <= '0;
        block_q[bank]   <= '0;
        rewrite_q[bank] <= 1'b0;
      end else begin
        cmd_q[bank].op <= grant_op;
        case (grant_op)
          RfRead:  cmd_q[bank].row <= source_row(req_row_i[read_coll], read_src);
          RfScrub: cmd_q[bank].row <= scrub_head;
          default: cmd_q[bank].row <= '0;
        endcase

        if (grant_op == RfWrite && wq_head_partial_i[bank]) block_q[bank] <= 2'd1;
        else if (grant_op == RfScrub) block_q[bank] <= 2'd2;
        else if (block_q[bank] != '0) block_q[bank] <= block_q[bank] - 1'b1;

        // The bank rewrites a scrubbed row after the port is free again, so
        // busy must cover that cycle.
        rewrite_q[bank] <= (block_q[bank] == 2'd1) && (cmd_q[bank].op == RfIdle);
      end
    end

`ifndef SYNTHESIS
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset synchronously on purpose
    assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(winner))
    else $error("gsc_coll_arb: bank %0d has two oldest readers", bank);
    assert property (@(posedge clk) disable iff (!rst_ni) read_valid && block_q[bank] == '0
                     |-> grant_op != RfIdle)
    else $error("gsc_coll_arb: bank %0d idle with a read pending", bank);
    assert property (@(posedge clk) disable iff (!rst_ni) read_valid && read_starved &&
                     block_q[bank] == '0 |-> grant_op == RfRead)
    else $error("gsc_coll_arb: bank %0d passed over a starved read", bank);
    assert property (@(posedge clk) disable iff (!rst_ni) read_valid |->
                     ##[0:ReadAgeLimit+2] (grant_op == RfRead || !read_valid))
    else $error("gsc_coll_arb: bank %0d left a read waiting past its bound", bank);
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  assign rf_cmd_o = cmd_q;

  // Busy, scrub rewrites included
  always_comb begin
    busy_o = 1'b0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (scrub_valid[bank] || block_q[bank] != '0 || cmd_q[bank].op != RfIdle) busy_o = 1'b1;
      if (rewrite_q[bank]) busy_o = 1'b1;
    end
  end

endmodule
