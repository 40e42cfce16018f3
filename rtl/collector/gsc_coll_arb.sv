// Bank arbiter of one slice. Every cycle each bank grants one access: the
// oldest collector's pending read, the head of its write queue or the head of
// its scrub queue. A request that has waited its limit goes ahead of those that
// have not. A scrub that finds its queue full stays held in its collector, and
// the arbiter moves held scrubs into the queue oldest collector first.
module gsc_coll_arb
  import gsc_pkg::*;
  import gsc_rf_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    // A shorter aging limit keeps the formal bounds of the scrubs short
    parameter int unsigned ScrubAge = gsc_rf_pkg::ScrubAgeLimit,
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
    output logic    [NumBanks-1:0]                  scrub_refused_o,
    input  logic    [   Colls-1:0][            2:0] held_i,
    output logic    [NumBanks-1:0]                  held_take_o,
    output logic    [NumBanks-1:0][   CollBits-1:0] held_coll_o,
    output logic    [NumBanks-1:0][            1:0] held_src_o,
    output logic    [NumBanks-1:0]                  gnt_valid_o,
    output logic    [NumBanks-1:0][   CollBits-1:0] gnt_coll_o,
    output logic    [NumBanks-1:0][            1:0] gnt_src_o,
    output rf_cmd_t [NumBanks-1:0]                  rf_cmd_o,
    output logic                                    busy_o
);

  localparam int unsigned AgeBits = $clog2(ScrubAge + 1);
  localparam int unsigned HeadBound = ScrubAge + 3;
  localparam int unsigned WriteAgeBits = $clog2(WriteAgeLimit + 1);
  localparam int unsigned ReadAgeBits = $clog2(ReadAgeLimit + 1);
  localparam int unsigned ScrubCountBits = $clog2(ScrubDepth + 1);

  rf_cmd_t [NumBanks-1:0] cmd_q;
  logic [NumBanks-1:0][1:0] block_q;
  logic [NumBanks-1:0] rewrite_q;
  logic [NumBanks-1:0] scrub_valid;
  logic [NumBanks-1:0] scrub_ready;

  /* verilator lint_off UNUSEDSIGNAL */
  // The count is read by the assertions only
  logic [NumBanks-1:0][ScrubCountBits-1:0] scrub_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Source codes run from 0 to 2, and 3 never occurs.
  function automatic row_t source_row(row_t [2:0] rows, logic [1:0] src);
    case (src)
      2'd1: return rows[1];
      2'd2: return rows[2];
      default: return rows[0];
    endcase
  endfunction

  // Oldest of the flagged collectors
  function automatic logic [Colls-1:0] oldest(logic [Colls-1:0] flagged,
                                              logic [Colls-1:0][Colls-1:0] older);
    logic [Colls-1:0] winners;
    for (int coll = 0; coll < Colls; coll++) begin
      winners[coll] = flagged[coll];
      for (int other = 0; other < Colls; other++) begin
        if (other != coll && flagged[other] && older[other][coll]) winners[coll] = 1'b0;
      end
    end
    return winners;
  endfunction

  // Per-bank grant
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic [Colls-1:0] bank_req;
    logic [Colls-1:0] winner;
    logic [Colls-1:0][1:0] winner_src;
    logic read_valid;
    logic [CollBits-1:0] read_coll;
    logic [1:0] read_src;

    logic [Colls-1:0] bank_held;
    logic [Colls-1:0] held_winner;
    logic [Colls-1:0][1:0] held_src;
    logic held_valid;
    logic [CollBits-1:0] held_coll;
    logic [1:0] held_pick_src;
    logic queue_push;
    row_t queue_row;

    logic read_starved;
    logic [ReadAgeBits-1:0] read_age_q;
    logic write_ok;
    logic write_aged;
    logic write_full;
    logic scrub_aged;
    logic scrub_pop;
    row_t scrub_head;
    logic [AgeBits-1:0] scrub_age_q;
    logic [WriteAgeBits-1:0] write_age_q;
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

      winner = oldest(bank_req, older_i);

      read_valid = 1'b0;
      read_coll = '0;
      read_src = '0;
      for (int coll = Colls - 1; coll >= 0; coll--) begin
        if (winner[coll]) begin
          read_valid = 1'b1;
          read_coll  = CollBits'(coll);
          read_src   = winner_src[coll];
        end
      end
    end

    // Oldest collector holding a scrub of this bank, lowest source first
    always_comb begin
      for (int coll = 0; coll < Colls; coll++) begin
        bank_held[coll] = 1'b0;
        held_src[coll]  = 2'd0;
        for (int src = 2; src >= 0; src--) begin
          if (held_i[coll][src] && req_bank_i[coll][src] == bank_t'(bank)) begin
            bank_held[coll] = 1'b1;
            held_src[coll]  = 2'(src);
          end
        end
      end

      held_winner = oldest(bank_held, older_i);

      held_valid = 1'b0;
      held_coll = '0;
      held_pick_src = '0;
      for (int coll = Colls - 1; coll >= 0; coll--) begin
        if (held_winner[coll]) begin
          held_valid = 1'b1;
          held_coll = CollBits'(coll);
          held_pick_src = held_src[coll];
        end
      end
    end

    // A held scrub takes the free entry ahead of a newly corrected read, whose
    // scrub is then held in turn.
    assign queue_push = held_valid | scrub_push_i[bank];
    assign queue_row = held_valid ? source_row(
        req_row_i[held_coll], held_pick_src
    ) : scrub_row_i[bank];
    assign held_take_o[bank] = held_valid & scrub_ready[bank];
    assign held_coll_o[bank] = held_coll;
    assign held_src_o[bank] = held_pick_src;
    assign scrub_refused_o[bank] = scrub_push_i[bank] & (held_valid | ~scrub_ready[bank]);

    // Scrub queue
    gsc_fifo #(
        .T    (row_t),
        .Depth(ScrubDepth)
    ) u_scrub (
        .clk         (clk),
        .rst_ni      (rst_ni),
        .flush_i     (1'b0),
        .push_valid_i(queue_push),
        .push_ready_o(scrub_ready[bank]),
        .push_data_i (queue_row),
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

    assign scrub_aged = (scrub_age_q == AgeBits'(ScrubAge));

    // We never grant a write twice in a row, because the queue head and count
    // move only when the bank executes the first one.
    assign write_ok   = (wq_count_i[bank] != '0) && (cmd_q[bank].op != RfWrite);
    assign write_aged = (write_age_q == WriteAgeBits'(WriteAgeLimit));
    assign write_full = (wq_count_i[bank] > WqCountBits'(WqUrgent));

    // Write aging
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        write_age_q <= '0;
      end else if (grant_op == RfWrite || wq_count_i[bank] == '0) begin
        write_age_q <= '0;
      end else if (!write_aged) begin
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

    // Grant priority, aged requests first
    always_comb begin
      grant_op = RfIdle;
      if (block_q[bank] != '0) grant_op = RfIdle;
      else if (read_valid && read_starved) grant_op = RfRead;
      else if (write_ok && write_aged) grant_op = RfWrite;
      else if (scrub_valid[bank] && scrub_aged) grant_op = RfScrub;
      else if (write_ok && write_full) grant_op = RfWrite;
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

    // Aged writes and scrubs, held scrubs
    assert property (@(posedge clk) disable iff (!rst_ni) write_ok && write_aged &&
                     block_q[bank] == '0 && !(read_valid && read_starved) |-> grant_op == RfWrite)
    else $error("gsc_coll_arb: bank %0d passed over an aged write", bank);
    assert property (@(posedge clk) disable iff (!rst_ni) scrub_valid[bank] && scrub_aged &&
                     block_q[bank] == '0 && !(read_valid && read_starved) && !(write_ok && write_aged)
                     |-> grant_op == RfScrub)
    else $error("gsc_coll_arb: bank %0d passed over an aged scrub", bank);
    assert property (@(posedge clk) disable iff (!rst_ni) scrub_valid[bank] |->
                     ##[0:HeadBound] scrub_pop)
    else $error("gsc_coll_arb: bank %0d left its scrub queue's head waiting past its bound", bank);
    assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(held_winner))
    else $error("gsc_coll_arb: bank %0d has two oldest held scrubs", bank);

    // The queue's count follows the scrubs taken in and granted
    logic [ScrubCountBits-1:0] scrub_expect_q;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        scrub_expect_q <= '0;
      end else begin
        scrub_expect_q <= scrub_count[bank] + ScrubCountBits'(held_take_o[bank] ||
            (scrub_push_i[bank] && !scrub_refused_o[bank])) - ScrubCountBits'(scrub_pop);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_ni) scrub_count[bank] == scrub_expect_q)
    else $error("gsc_coll_arb: bank %0d lost a scrub on its way into the queue", bank);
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
