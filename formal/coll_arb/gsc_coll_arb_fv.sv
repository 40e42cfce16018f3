// Bank arbiter at two collectors, driven by a model of its neighbours
module gsc_coll_arb_fv
  import gsc_pkg::*;
  import gsc_rf_pkg::*;
#(
    parameter int unsigned ChoiceBits = 128
) (
    input logic                  clk,
    input logic                  rst_ni,
    input logic [ChoiceBits-1:0] choice_i
);

  localparam int unsigned Colls = 2;
  localparam int unsigned CollBits = 1;
  localparam int unsigned ScrubBits = $clog2(ScrubDepth + 1);

  // Cycles a request may wait for its command. A read of the oldest
  // collector may queue behind two more of its own sources in the same bank,
  // each taking up to ReadAgeLimit cycles plus a scrub's two held cycles. A
  // write queue more than half full can wait behind a lock, an aged read and
  // an aged scrub. While the scrub queue is not empty one scrub leaves it at
  // least once in ScrubLeave cycles, so a queued scrub waits for at most
  // ScrubDepth of them, and a held scrub for at most three of each collector.
  // The proof of the scrub bounds takes an aging limit of 4, which shortens
  // them to 8 and 32 cycles. The held bound is checked in simulation only,
  // at the real limit like every property there.
  localparam int unsigned ReadBound = 8;
  localparam int unsigned HeadBound = ReadAgeLimit + 2;
  localparam int unsigned StarveBound = 3 * (HeadBound + 1) - 1;
  localparam int unsigned UrgentBound = 5;
  localparam int unsigned WriteBound = WriteAgeLimit + 5;
`ifdef FV_SMALL_AGE
  localparam int unsigned ScrubAge = 4;
`else
  localparam int unsigned ScrubAge = ScrubAgeLimit;
`endif
  localparam int unsigned ScrubLeave = ScrubAge + 4;
  localparam int unsigned ScrubBound = ScrubLeave;
  localparam int unsigned QueuedBound = ScrubDepth * ScrubLeave;
  localparam int unsigned HeldBound = 3 * Colls * ScrubLeave;
  localparam int unsigned WaitBits = 7;

  function automatic gsc_cfg_t small_cfg();
    gsc_cfg_t cfg;
    cfg = GscFullCfg;
    cfg.num_collectors = Colls;
    return cfg;
  endfunction

  localparam gsc_cfg_t Cfg = small_cfg();

  typedef struct packed {
    logic                              calm;
    logic                              alloc;
    logic [CollBits-1:0]               alloc_coll;
    logic [Colls-1:0]                  flush;
    logic [2:0]                        need;
    bank_t [2:0]                       bank;
    row_t [2:0]                        row;
    logic [NumBanks-1:0][1:0]          wq_push;
    logic [NumBanks-1:0]               wq_partial;
    logic [NumBanks-1:0]               scrub_push;
    row_t [NumBanks-1:0]               scrub_row;
    logic [NumBanks-1:0]               watch;
    logic [Colls-1:0]                  free;
    logic [NumBanks-1:0]               tag;
    logic [NumBanks-1:0][CollBits-1:0] tag_coll;
    logic [NumBanks-1:0][1:0]          tag_src;
  } choice_t;

  // The scrub bounds are proved with every request in bank 0. A bank's
  // grants depend on no other bank's requests, and the model can hold a
  // collector busy or keep it from being allocated again as requests in
  // other banks would, so bank 0 stands for every bank.
  choice_t choice;

  always_comb begin
    choice = choice_t'(choice_i[$bits(choice_t)-1:0]);
`ifdef FV_ONE_BANK
    choice.bank = '0;
    for (int bank = 1; bank < NumBanks; bank++) begin
      choice.wq_push[bank] = '0;
      choice.scrub_push[bank] = 1'b0;
    end
`endif
  end

  // Unit under test
  logic    [   Colls-1:0][            2:0] req_q;
  bank_t   [   Colls-1:0][            2:0] bank_q;
  row_t    [   Colls-1:0][            2:0] row_q;
  logic    [   Colls-1:0][      Colls-1:0] older_q;
  logic    [NumBanks-1:0][WqCountBits-1:0] wq_count_q;
  logic    [NumBanks-1:0]                  gnt_valid;
  logic    [NumBanks-1:0][   CollBits-1:0] gnt_coll;
  logic    [NumBanks-1:0][            1:0] gnt_src;
  rf_cmd_t [NumBanks-1:0]                  rf_cmd;
  logic                                    busy;
  logic    [NumBanks-1:0]                  refused;
  logic    [   Colls-1:0][            2:0] held_q;
  logic    [NumBanks-1:0]                  held_take;
  logic    [NumBanks-1:0][   CollBits-1:0] held_coll;
  logic    [NumBanks-1:0][            1:0] held_src;
  row_t    [NumBanks-1:0]                  push_row;

  gsc_coll_arb #(
      .Cfg     (Cfg),
      .ScrubAge(ScrubAge)
  ) u_arb (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .req_i            (req_q),
      .req_bank_i       (bank_q),
      .req_row_i        (row_q),
      .older_i          (older_q),
      .wq_count_i       (wq_count_q),
      .wq_head_partial_i(choice.wq_partial),
      .scrub_push_i     (choice.scrub_push),
      .scrub_row_i      (push_row),
      .scrub_refused_o  (refused),
      .held_i           (held_q),
      .held_take_o      (held_take),
      .held_coll_o      (held_coll),
      .held_src_o       (held_src),
      .gnt_valid_o      (gnt_valid),
      .gnt_coll_o       (gnt_coll),
      .gnt_src_o        (gnt_src),
      .rf_cmd_o         (rf_cmd),
      .busy_o           (busy)
  );

  // Run mode, picked in the first cycle after reset. A calm run never fills a
  // write queue past half, and reads have a tighter bound there.
  logic started_q;
  logic calm_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      calm_q    <= 1'b0;
    end else begin
      started_q <= 1'b1;
      if (!started_q) calm_q <= choice.calm;
    end
  end

  // Collectors. One allocation per cycle, and a new collector is younger
  // than every busy collector, as in the collector. A collector stays busy
  // until it is released or allocated again, neither of which it may do
  // while a read is pending or a scrub is held. A read that has been granted
  // may ask once for a scrub, tagged with its collector and source, until
  // its collector is released. Untagged scrubs come from reads that the
  // model does not follow, and one that is refused is not held.
  logic [Colls-1:0][2:0] granted;
  logic [Colls-1:0][2:0] oldest;
  logic [Colls-1:0] busy_q;
  logic [Colls-1:0][2:0] done_q;
  logic [Colls-1:0] release_now;
  logic [Colls-1:0] alloc_now;
  logic [NumBanks-1:0] tag_ok;

  // A collector does not leave in the cycle in which its read returns
  logic [Colls-1:0] returning;

  always_comb begin
    returning = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      tag_ok[bank] = choice.scrub_push[bank] && choice.tag[bank] && choice.tag_src[bank] != 2'd3 &&
          busy_q[choice.tag_coll[bank]] && done_q[choice.tag_coll[bank]][choice.tag_src[bank]] &&
          bank_q[choice.tag_coll[bank]][choice.tag_src[bank]] == bank_t'(bank);
      push_row[bank] = tag_ok[bank] ? row_q[choice.tag_coll[bank]][choice.tag_src[bank]] :
          choice.scrub_row[bank];
      if (tag_ok[bank]) returning[choice.tag_coll[bank]] = 1'b1;
    end
    for (int coll = 0; coll < Colls; coll++) begin
      release_now[coll] = choice.free[coll] && busy_q[coll] && req_q[coll] == '0 &&
          held_q[coll] == '0 && !returning[coll];
      alloc_now[coll] = choice.alloc && choice.alloc_coll == CollBits'(coll) && req_q[coll] == '0 &&
          held_q[coll] == '0 && !returning[coll] && !choice.flush[coll];
    end
  end

  always_comb begin
    granted = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (gnt_valid[bank]) granted[gnt_coll[bank]][gnt_src[bank]] = 1'b1;
    end
  end

  always_comb begin
    for (int coll = 0; coll < Colls; coll++) begin
      for (int src = 0; src < 3; src++) begin
        oldest[coll][src] = req_q[coll][src];
        for (int other = 0; other < Colls; other++) begin
          for (int other_src = 0; other_src < 3; other_src++) begin
            if (other != coll && req_q[other][other_src] && older_q[other][coll] &&
                bank_q[other][other_src] == bank_q[coll][src]) begin
              oldest[coll][src] = 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q   <= '0;
      bank_q  <= '0;
      row_q   <= '0;
      older_q <= '0;
      busy_q  <= '0;
      done_q  <= '0;
    end else begin
      for (int coll = 0; coll < Colls; coll++) begin
        if (choice.flush[coll]) begin
          req_q[coll] <= '0;
        end else if (alloc_now[coll]) begin
          req_q[coll]  <= choice.need;
          bank_q[coll] <= choice.bank;
          row_q[coll]  <= choice.row;
          for (int other = 0; other < Colls; other++) begin
            if (other != coll) begin
              older_q[other][coll] <= busy_q[other] && !release_now[other];
              older_q[coll][other] <= 1'b0;
            end
          end
        end else begin
          req_q[coll] <= req_q[coll] & ~granted[coll];
        end

        // Busy collectors and their granted reads
        if (alloc_now[coll]) busy_q[coll] <= 1'b1;
        else if (release_now[coll]) busy_q[coll] <= 1'b0;
        if (alloc_now[coll] || release_now[coll]) begin
          done_q[coll] <= '0;
        end else begin
          done_q[coll] <= done_q[coll] | granted[coll];
          for (int bank = 0; bank < NumBanks; bank++) begin
            if (tag_ok[bank] && choice.tag_coll[bank] == CollBits'(coll)) begin
              done_q[coll][choice.tag_src[bank]] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Held scrubs, and the oldest collector holding one per bank
  logic [NumBanks-1:0] held_any;
  logic [NumBanks-1:0][CollBits-1:0] held_pick_coll;
  logic [NumBanks-1:0][1:0] held_pick_src;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      logic [Colls-1:0] holding;
      logic [Colls-1:0][1:0] lowest;
      held_any[bank] = 1'b0;
      held_pick_coll[bank] = '0;
      held_pick_src[bank] = '0;
      for (int coll = 0; coll < Colls; coll++) begin
        holding[coll] = 1'b0;
        lowest[coll]  = '0;
        for (int src = 2; src >= 0; src--) begin
          if (held_q[coll][src] && bank_q[coll][src] == bank_t'(bank)) begin
            holding[coll] = 1'b1;
            lowest[coll]  = 2'(src);
          end
        end
      end
      for (int coll = 0; coll < Colls; coll++) begin
        logic younger;
        younger = 1'b0;
        for (int other = 0; other < Colls; other++) begin
          if (other != coll && holding[other] && older_q[other][coll]) younger = 1'b1;
        end
        if (holding[coll] && !younger && !held_any[bank]) begin
          held_any[bank] = 1'b1;
          held_pick_coll[bank] = CollBits'(coll);
          held_pick_src[bank] = lowest[coll];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (held_take[bank]) held_q[held_coll[bank]][held_src[bank]] <= 1'b0;
        if (tag_ok[bank] && refused[bank])
          held_q[choice.tag_coll[bank]][choice.tag_src[bank]] <= 1'b1;
      end
    end
  end

  // Write queues. The bank pops the head when it executes the write, and the
  // count follows a cycle later.
  logic [NumBanks-1:0] write_cmd;
  logic [NumBanks-1:0][WqCountBits-1:0] wq_next;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      write_cmd[bank] = (rf_cmd[bank].op == RfWrite);
      wq_next[bank] = wq_count_q[bank] + WqCountBits'(choice.wq_push[bank]) -
          WqCountBits'(write_cmd[bank] && wq_count_q[bank] != '0);
      if (wq_next[bank] > WqCountBits'(calm_q ? WqUrgent : WqDepth) ||
          wq_count_q[bank] + WqCountBits'(choice.wq_push[bank]) > WqCountBits'(WqDepth)) begin
        wq_next[bank] = wq_count_q[bank] - WqCountBits'(write_cmd[bank] && wq_count_q[bank] != '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) wq_count_q <= '0;
    else wq_count_q <= wq_next;
  end

  // Scrub queues. A command seen now was granted last cycle, so it has
  // already left the arbiter's queue. A held scrub takes a free entry ahead
  // of a new one, which is refused.
  logic [NumBanks-1:0][ScrubBits-1:0] scrub_base_q;
  logic [NumBanks-1:0][ScrubBits-1:0] scrub_count;
  row_t [NumBanks-1:0][ScrubDepth-1:0] scrub_rows_q;
  logic [NumBanks-1:0] scrub_cmd;
  logic [NumBanks-1:0] scrub_room;
  logic [NumBanks-1:0] scrub_take;
  row_t [NumBanks-1:0] take_row;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      scrub_cmd[bank] = (rf_cmd[bank].op == RfScrub);
      scrub_count[bank] = scrub_base_q[bank] - ScrubBits'(scrub_cmd[bank] && scrub_base_q[bank] != '0);
      scrub_room[bank] = scrub_count[bank] < ScrubBits'(ScrubDepth);
      scrub_take[bank] = (held_any[bank] || choice.scrub_push[bank]) && scrub_room[bank];
      take_row[bank] = held_any[bank] ? row_q[held_pick_coll[bank]][held_pick_src[bank]] :
          push_row[bank];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_base_q <= '0;
      scrub_rows_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        scrub_base_q[bank] <= scrub_count[bank] + ScrubBits'(scrub_take[bank]);
        if (scrub_cmd[bank]) begin
          for (int entry = 0; entry < ScrubDepth - 1; entry++) begin
            scrub_rows_q[bank][entry] <= scrub_rows_q[bank][entry+1];
          end
        end
        if (scrub_take[bank]) scrub_rows_q[bank][scrub_count[bank]] <= take_row[bank];
      end
    end
  end

  // One watched scrub per bank, picked when it is queued. Since any queued
  // scrub can be the watched one, its order stands for all of them.
  logic [NumBanks-1:0] watch_q;
  row_t [NumBanks-1:0] watch_row_q;
  logic [NumBanks-1:0][ScrubBits-1:0] watch_pos_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q     <= '0;
      watch_row_q <= '0;
      watch_pos_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (watch_q[bank]) begin
          if (scrub_cmd[bank] && watch_pos_q[bank] == '0) watch_q[bank] <= 1'b0;
          else if (scrub_cmd[bank]) watch_pos_q[bank] <= watch_pos_q[bank] - 1'b1;
        end else if (scrub_take[bank] && choice.watch[bank]) begin
          watch_q[bank]     <= 1'b1;
          watch_row_q[bank] <= take_row[bank];
          watch_pos_q[bank] <= scrub_count[bank];
        end
      end
    end
  end

  // Expected bank commands
  logic [NumBanks-1:0] read_expect_q;
  row_t [NumBanks-1:0] row_expect_q;
  logic [NumBanks-1:0] partial_q;
  logic [NumBanks-1:0][1:0] lock_q;
  row_t [NumBanks-1:0] row_granted;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      row_granted[bank] = row_q[gnt_coll[bank]][gnt_src[bank]];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_expect_q <= '0;
      row_expect_q  <= '0;
      partial_q     <= '0;
      lock_q        <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        read_expect_q[bank] <= gnt_valid[bank];
        row_expect_q[bank]  <= row_granted[bank];
        partial_q[bank]     <= choice.wq_partial[bank];
        if (scrub_cmd[bank]) lock_q[bank] <= 2'd2;
        else if (write_cmd[bank] && partial_q[bank]) lock_q[bank] <= 2'd1;
        else if (lock_q[bank] != '0) lock_q[bank] <= lock_q[bank] - 1'b1;
      end
    end
  end

  // Busy as the arbiter sees it: a scrub queued, a command in the bank, the
  // port held for a locked sequence's next cycle, or a scrub's rewrite
  logic busy_expect;
  logic busy_rewrite;
  logic [NumBanks-1:0] scrub_tail_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_tail_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) scrub_tail_q[bank] <= (lock_q[bank] == 2'd2);
    end
  end

  always_comb begin
    busy_expect  = 1'b0;
    busy_rewrite = 1'b0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (scrub_count[bank] != '0 || rf_cmd[bank].op != RfIdle || lock_q[bank] == 2'd2 ||
          scrub_tail_q[bank]) begin
        busy_expect = 1'b1;
      end
      if (scrub_tail_q[bank]) busy_rewrite = 1'b1;
    end
  end

  // Waiting times
  logic [Colls-1:0][2:0][WaitBits-1:0] read_wait_q;
  logic [NumBanks-1:0][WaitBits-1:0] urgent_wait_q;
  logic [NumBanks-1:0][WaitBits-1:0] write_wait_q;
  logic [NumBanks-1:0][WaitBits-1:0] scrub_wait_q;
  logic [NumBanks-1:0][WaitBits-1:0] watch_wait_q;
  logic [Colls-1:0][2:0][WaitBits-1:0] held_wait_q;

  function automatic logic [WaitBits-1:0] count_up(logic [WaitBits-1:0] wait_q, logic waiting);
    if (!waiting) return '0;
    return (wait_q == '1) ? wait_q : wait_q + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q   <= '0;
      urgent_wait_q <= '0;
      write_wait_q  <= '0;
      scrub_wait_q  <= '0;
      watch_wait_q  <= '0;
      held_wait_q   <= '0;
    end else begin
      for (int coll = 0; coll < Colls; coll++) begin
        for (int src = 0; src < 3; src++) begin
          held_wait_q[coll][src] <= count_up(held_wait_q[coll][src], held_q[coll][src]);
        end
      end
      for (int coll = 0; coll < Colls; coll++) begin
        for (int src = 0; src < 3; src++) begin
          read_wait_q[coll][src] <= count_up(
              read_wait_q[coll][src],
              oldest[coll][src] && !granted[coll][src] && !choice.flush[coll]
          );
        end
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        urgent_wait_q[bank] <= count_up(
            urgent_wait_q[bank], wq_count_q[bank] > WqCountBits'(WqUrgent) && !write_cmd[bank]
        );
        write_wait_q[bank] <= count_up(
            write_wait_q[bank], wq_count_q[bank] != '0 && !write_cmd[bank]
        );
        scrub_wait_q[bank] <= count_up(
            scrub_wait_q[bank], scrub_count[bank] != '0 && !scrub_cmd[bank]
        );
        watch_wait_q[bank] <= count_up(
            watch_wait_q[bank], watch_q[bank] && !(scrub_cmd[bank] && watch_pos_q[bank] == '0)
        );
      end
    end
  end

  // Waiting time of a bank's oldest read, restarted by every read grant of
  // the bank. It reaches ReadAgeLimit only while the bank serves writes or
  // scrubs, and the bank held for a locked sequence adds up to two cycles.
  logic [NumBanks-1:0] read_pending;
  logic [NumBanks-1:0] bank_held;
  logic [NumBanks-1:0][WaitBits-1:0] head_wait_q;

  always_comb begin
    read_pending = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      bank_held[bank] = scrub_cmd[bank] || lock_q[bank] == 2'd2 || (write_cmd[bank] && partial_q[bank]);
      for (int coll = 0; coll < Colls; coll++) begin
        for (int src = 0; src < 3; src++) begin
          if (req_q[coll][src] && bank_q[coll][src] == bank_t'(bank)) read_pending[bank] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_wait_q <= '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        head_wait_q[bank] <= count_up(head_wait_q[bank], read_pending[bank] && !gnt_valid[bank]);
      end
    end
  end

  // Sources of a collector that precede a source in its bank and are no
  // longer pending, each of which took one read grant at most
  function automatic logic [1:0] served_before(int coll, int src);
    logic [1:0] count = '0;
    for (int other = 0; other < src; other++) begin
      if (bank_q[coll][other] == bank_q[coll][src] && !req_q[coll][other]) count += 1'b1;
    end
    return count;
  endfunction

`ifdef FORMAL
  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;
  assume property (@(posedge clk) rst_ni == init_q);
`endif

  // Properties, each as one expression for the proof. The proof runs the
  // calm-run bounds (FV_CALM) apart from the rest, with lemmas that tie the
  // model's queues and waiting times to the arbiter's own state.
`ifndef FORMAL
  `define FV_CALM_PROPS
  `define FV_ORDER_PROPS
  `define FV_SCRUB_PROPS
  `define FV_READ_PROPS
  `define FV_LOCK_LEMMAS
  `define FV_BASE_PROPS
`elsif FV_CALM
  `define FV_CALM_PROPS
  `define FV_LOCK_LEMMAS
`elsif FV_ORDER
  `define FV_ORDER_PROPS
`elsif FV_SCRUB
  `define FV_SCRUB_PROPS
  `define FV_LOCK_LEMMAS
`elsif FV_READ
  `define FV_READ_PROPS
  `define FV_LOCK_LEMMAS
`else
  `define FV_BASE_PROPS
`endif

`ifdef FV_BASE_PROPS
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_prop
    // Grant only to the oldest pending request of this bank
    assert property (@(posedge clk) !rst_ni || !gnt_valid[bank] ||
                     (req_q[gnt_coll[bank]][gnt_src[bank]] &&
                      bank_q[gnt_coll[bank]][gnt_src[bank]] == bank_t'(bank) &&
                      oldest[gnt_coll[bank]][gnt_src[bank]]));

    // A read command is exactly the granted read
    assert property (@(posedge clk) !rst_ni || read_expect_q[bank] == (rf_cmd[bank].op == RfRead));
    assert property (@(posedge clk) !rst_ni || !read_expect_q[bank] ||
                     rf_cmd[bank].row == row_expect_q[bank]);

    // One access per bank cycle, locked sequences included
    assert property (@(posedge clk) !rst_ni || lock_q[bank] == '0 || rf_cmd[bank].op == RfIdle);

    // Writes and scrubs only from a queued entry, scrubs in order
    assert property (@(posedge clk) !rst_ni || !write_cmd[bank] || wq_count_q[bank] != '0);
    assert property (@(posedge clk) !rst_ni || !scrub_cmd[bank] || scrub_base_q[bank] != '0);

    // A new scrub enters the queue only if it has room and no scrub is held,
    // a held scrub whenever it has room, from the oldest holding collector
    assert property (@(posedge clk) !rst_ni || refused[bank] ==
                     (choice.scrub_push[bank] && (held_any[bank] || !scrub_room[bank])));
    assert property (@(posedge clk) !rst_ni || held_take[bank] == (held_any[bank] && scrub_room[bank]));
    assert property (@(posedge clk) !rst_ni || !held_take[bank] ||
                     (held_coll[bank] == held_pick_coll[bank] && held_src[bank] == held_pick_src[bank]));

    // Progress, whatever the write queues hold
    assert property (@(posedge clk) !rst_ni || urgent_wait_q[bank] <= WaitBits'(UrgentBound));
    assert property (@(posedge clk) !rst_ni || write_wait_q[bank] <= WaitBits'(WriteBound));
    assert property (@(posedge clk) !rst_ni || scrub_wait_q[bank] <= WaitBits'(ScrubBound));
  end

  assert property (@(posedge clk) !rst_ni || busy == busy_expect);
`endif

`ifdef FV_ORDER_PROPS
  // Scrubs in order, held ones included
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_order
    assert property (@(posedge clk) !rst_ni || !(watch_q[bank] && scrub_cmd[bank] &&
                     watch_pos_q[bank] == '0) || rf_cmd[bank].row == watch_row_q[bank]);
    assert property (@(posedge clk) !rst_ni || !watch_q[bank] ||
                     watch_pos_q[bank] < scrub_base_q[bank]);
  end
`endif

`ifdef FV_SCRUB_PROPS
  // Queued scrubs within their bound, whatever the write queues hold
  assert property (@(posedge clk) !rst_ni || scrub_wait_q[0] <= WaitBits'(ScrubBound));

  // Lemmas
  assert property (@(posedge clk) !rst_ni || u_arb.g_bank[0].u_scrub.count == scrub_count[0]);
  assert property (@(posedge clk) !rst_ni || scrub_base_q[0] <= ScrubBits'(ScrubDepth));
  assert property (@(posedge clk) !rst_ni || u_arb.g_bank[0].scrub_age_q <= 7'(ScrubAge));
  assert property (@(posedge clk) !rst_ni || scrub_cmd[0] ||
                   u_arb.g_bank[0].scrub_age_q == 7'(ScrubAge) ||
                   scrub_wait_q[0] <= WaitBits'(u_arb.g_bank[0].scrub_age_q));
  assert property (@(posedge clk) !rst_ni || !watch_q[0] || watch_pos_q[0] < scrub_base_q[0]);
  assert property (@(posedge clk) !rst_ni || !watch_q[0] || watch_wait_q[0] <= WaitBits'(QueuedBound));
`endif

`ifdef FV_CALM_PROPS
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_calm
    assert property (@(posedge clk) !rst_ni || !calm_q ||
                     scrub_wait_q[bank] <= WaitBits'(ScrubBound));

    // Lemmas
    assert property (@(posedge clk) !rst_ni || u_arb.g_bank[bank].u_scrub.count == scrub_count[bank]);
    assert property (@(posedge clk) !rst_ni || !scrub_cmd[bank] || scrub_base_q[bank] != '0);
    assert property (@(posedge clk) !rst_ni || scrub_base_q[bank] <= ScrubBits'(ScrubDepth));
    assert property (@(posedge clk) !rst_ni || u_arb.g_bank[bank].scrub_age_q <= 7'(ScrubAge));
    assert property (@(posedge clk) !rst_ni || scrub_cmd[bank] ||
                     u_arb.g_bank[bank].scrub_age_q == 7'(ScrubAge) ||
                     scrub_wait_q[bank] <= WaitBits'(u_arb.g_bank[bank].scrub_age_q));
    assert property (@(posedge clk) !rst_ni || !calm_q || wq_count_q[bank] <= WqCountBits'(WqUrgent));
  end

  for (genvar coll = 0; coll < Colls; coll++) begin : g_read
    for (genvar src = 0; src < 3; src++) begin : g_src
      assert property (@(posedge clk) !rst_ni || !calm_q ||
                       read_wait_q[coll][src] <= WaitBits'(ReadBound));
    end
  end
`endif

`ifdef FV_LOCK_LEMMAS
  // Lemmas of the bank locks and the collectors' age order
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_lock
    assert property (@(posedge clk) !rst_ni || (u_arb.block_q[bank] == 2'd2) == scrub_cmd[bank]);
    assert property (@(posedge clk) !rst_ni || (u_arb.block_q[bank] == 2'd1) ==
                     (lock_q[bank] == 2'd2 || (write_cmd[bank] && partial_q[bank])));
    assert property (@(posedge clk) !rst_ni || u_arb.block_q[bank] != 2'd3);
    assert property (@(posedge clk) !rst_ni || lock_q[bank] != 2'd3);
  end

  assert property (@(posedge clk) !rst_ni || !busy_q[0] || !busy_q[1] ||
                   older_q[0][1] != older_q[1][0]);
  for (genvar coll = 0; coll < Colls; coll++) begin : g_busy
    assert property (@(posedge clk) !rst_ni || busy_q[coll] || (req_q[coll] == '0 && held_q[coll] == '0));
  end
`endif

`ifdef FV_READ_PROPS
  // Reads whatever the write queues do. A bank's oldest read that has waited
  // ReadAgeLimit cycles takes the bank's next free cycle.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_head
    assert property (@(posedge clk) !rst_ni || head_wait_q[bank] < WaitBits'(ReadAgeLimit) ||
                     !read_pending[bank] || bank_held[bank] || gnt_valid[bank]);
    assert property (@(posedge clk) !rst_ni || head_wait_q[bank] <= WaitBits'(HeadBound));

    // Lemmas
    assert property (@(posedge clk) !rst_ni || 9'(head_wait_q[bank]) + 9'(u_arb.block_q[bank]) <=
                     9'(HeadBound));
    assert property (@(posedge clk) !rst_ni || 32'(u_arb.g_bank[bank].read_age_q) ==
                     ((head_wait_q[bank] < WaitBits'(ReadAgeLimit)) ? 32'(head_wait_q[bank]) :
                     32'(ReadAgeLimit)));
  end

  for (genvar coll = 0; coll < Colls; coll++) begin : g_starve
    for (genvar src = 0; src < 3; src++) begin : g_src
      assert property (@(posedge clk) !rst_ni || read_wait_q[coll][src] <= WaitBits'(StarveBound));

      // Lemmas
      logic [1:0] served;
      logic [8:0] wait_limit;
      assign served = served_before(coll, src);
      assign wait_limit = 9'(head_wait_q[bank_q[coll][src]]) + 9'(served) * 9'(HeadBound + 1);

      assert property (@(posedge clk) !rst_ni || read_wait_q[coll][src] == '0 ||
                       (req_q[coll][src] && oldest[coll][src]));
      assert property (@(posedge clk) !rst_ni || !req_q[coll][src] || !oldest[coll][src] ||
                       9'(read_wait_q[coll][src]) <= wait_limit);
    end
  end
`endif

  // Busy through the rewrite of a scrub, two cycles after its command
`ifdef FV_BUSY_REWRITE
  assert property (@(posedge clk) !rst_ni || !busy_rewrite || busy);
`endif

`ifndef FORMAL
  // The same properties as sequences, for the simulator
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_seq
    assert property (@(posedge clk) disable iff (!rst_ni)
                     gnt_valid[bank] |-> req_q[gnt_coll[bank]][gnt_src[bank]] &&
                     bank_q[gnt_coll[bank]][gnt_src[bank]] == bank_t'(bank) &&
                     oldest[gnt_coll[bank]][gnt_src[bank]])
    else $error("bank %0d: grant to a request that is not the oldest", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     gnt_valid[bank] |=> rf_cmd[bank].op == RfRead &&
                     rf_cmd[bank].row == $past(
        row_granted[bank]
    ))
    else $error("bank %0d: read command differs from the grant", bank);

    assert property (@(posedge clk) disable iff (!rst_ni) rf_cmd[bank].op == RfRead |-> $past(
        gnt_valid[bank]
    ))
    else $error("bank %0d: read command without a grant", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     scrub_cmd[bank] |=> rf_cmd[bank].op == RfIdle [* 2])
    else $error("bank %0d: access during a scrub", bank);

    assert property (@(posedge clk) disable iff (!rst_ni) write_cmd[bank] && $past(
        choice.wq_partial[bank]
    ) |=> rf_cmd[bank].op == RfIdle)
    else $error("bank %0d: access during a partial write", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     write_cmd[bank] |-> wq_count_q[bank] != '0)
    else $error("bank %0d: write from an empty queue", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     scrub_cmd[bank] |-> scrub_base_q[bank] != '0 &&
                     rf_cmd[bank].row == scrub_rows_q[bank][0])
    else $error("bank %0d: scrub out of order or not queued", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     watch_q[bank] && scrub_cmd[bank] && watch_pos_q[bank] == '0 |->
                     rf_cmd[bank].row == watch_row_q[bank])
    else $error("bank %0d: watched scrub out of order", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     wq_count_q[bank] > WqCountBits'(WqUrgent) |->
                     ##[0:UrgentBound] write_cmd[bank])
    else $error("bank %0d: urgent write not served", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     wq_count_q[bank] != '0 |-> ##[0:WriteBound] write_cmd[bank])
    else $error("bank %0d: queued write not served", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     scrub_count[bank] != '0 |-> ##[0:ScrubBound] scrub_cmd[bank])
    else $error("bank %0d: scrub not served", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     choice.scrub_push[bank] |-> refused[bank] ||
                     (scrub_room[bank] && !held_any[bank]))
    else $error("bank %0d: new scrub refused with room and nothing held", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     refused[bank] |-> choice.scrub_push[bank] && (held_any[bank] || !scrub_room[bank]))
    else $error("bank %0d: scrub refused with room and nothing held", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     held_any[bank] && scrub_room[bank] |-> held_take[bank] &&
                     held_coll[bank] == held_pick_coll[bank] && held_src[bank] == held_pick_src[bank])
    else $error("bank %0d: held scrub not taken, or not the oldest", bank);

    assert property (@(posedge clk) disable iff (!rst_ni) held_take[bank] |-> held_any[bank] &&
                     scrub_room[bank])
    else $error("bank %0d: held scrub taken without room", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     scrub_take[bank] && choice.watch[bank] && !watch_q[bank] |=>
                     ##[0:QueuedBound] (scrub_cmd[bank] && rf_cmd[bank].row == watch_row_q[bank]))
    else $error("bank %0d: queued scrub not served within its bound", bank);
  end

  for (genvar coll = 0; coll < Colls; coll++) begin : g_seq_held
    for (genvar src = 0; src < 3; src++) begin : g_src
      assert property (@(posedge clk) disable iff (!rst_ni)
                       held_q[coll][src] |-> ##[1:HeldBound + 1] !held_q[coll][src])
      else $error("collector %0d source %0d: held scrub not queued within its bound", coll, src);
    end
  end

  for (genvar coll = 0; coll < Colls; coll++) begin : g_seq_read
    for (genvar src = 0; src < 3; src++) begin : g_src
      assert property (@(posedge clk) disable iff (!rst_ni)
                       calm_q && oldest[coll][src] |->
                       ##[0:ReadBound] (granted[coll][src] || choice.flush[coll]))
      else $error("collector %0d source %0d: oldest read not granted", coll, src);

      assert property (@(posedge clk) disable iff (!rst_ni)
                       oldest[coll][src] |->
                       ##[0:StarveBound] (granted[coll][src] || choice.flush[coll]))
      else $error("collector %0d source %0d: read starved by writes or scrubs", coll, src);
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_seq_head
    assert property (@(posedge clk) disable iff (!rst_ni)
                     read_pending[bank] && head_wait_q[bank] >= WaitBits'(ReadAgeLimit) &&
                     !bank_held[bank] |-> gnt_valid[bank])
    else $error("bank %0d: starved read passed over", bank);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     read_pending[bank] |-> ##[0:HeadBound] (gnt_valid[bank] || !read_pending[bank]))
    else $error("bank %0d: oldest read waited past its bound", bank);
  end

  assert property (@(posedge clk) disable iff (!rst_ni) busy == busy_expect)
  else $error("busy differs from the queued scrubs, commands and held banks");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   scrub_count != '0 || lock_q[0] == 2'd2 || lock_q[1] == 2'd2 ||
                   lock_q[2] == 2'd2 || lock_q[3] == 2'd2 |-> busy)
  else $error("busy low with a scrub or a held bank outstanding");
`endif

endmodule
