// I-cache test: fetch contexts and a line-fill model with random latency and errors
module tb_ifetch;

  import gsc_pkg::*;

  localparam gsc_cfg_t Cfg = GscFullCfg;
  localparam int NumWarps = 24;
  localparam int Cycles = 40000;
  localparam int AimCycles = 12000;
  localparam pc_t CodeBase = 32'h0001_0000;
  localparam int CodeBytes = 24 * 1024;
  localparam pc_t ErrorBase = 32'h0004_0000;
  localparam int ErrorBytes = 512;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  fetch_ctx_t [MaxWarps-1:0] ctx;
  warp_vec_t ibuf_empty;
  fetch_pkt_t fetch;
  fetch_pkt_t fetch_odd;
  logic quiesce;
  kill_t kill;
  warp_init_t warp_init;
  logic inv_req;
  logic inv_done;
  ifill_req_t fill_req;
  logic fill_ready;
  ifill_rsp_t fill_rsp;
  fetch_err_t err;
  logic busy;

  gsc_ifetch #(
      .Cfg(Cfg)
  ) dut (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .ctx_i       (ctx),
      .ibuf_empty_i(ibuf_empty),
      .fetch_o     (fetch),
      .fetch_odd_o (fetch_odd),
      .quiesce_i   (quiesce),
      .kill_i      (kill),
      .warp_init_i (warp_init),
      .inv_req_i   (inv_req),
      .inv_done_o  (inv_done),
      .fill_req_o  (fill_req),
      .fill_ready_i(fill_ready),
      .fill_rsp_i  (fill_rsp),
      .err_o       (err),
      .busy_o      (busy)
  );

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Memory model: contents change with every invalidate
  // ---------------------------------------------------------------------------

  int generation = 0;

  function automatic logic [63:0] word_at(pc_t pc, int gen);
    return {pc ^ 32'h5a5a_0000, pc * 32'd2654435761 + 32'(gen)};
  endfunction

  function automatic logic error_line(pc_t pc);
    return pc >= ErrorBase && pc < ErrorBase + ErrorBytes;
  endfunction

  // Each of the four error lines has its own pattern of beat responses, two of
  // them with different errors in one line
  function automatic logic [1:0] beat_resp(pc_t line, int beat);
    if (!error_line(line)) return AxiOkay;
    case (line[8:7])
      2'd0: return (beat == 2) ? AxiSlverr : AxiOkay;
      2'd1: return (beat == 0) ? AxiSlverr : ((beat == 2) ? AxiDecerr : AxiOkay);
      2'd2: return (beat == 0) ? AxiDecerr : ((beat == 2) ? AxiSlverr : AxiOkay);
      default: return (beat == 1) ? AxiSlverr : ((beat == 3) ? AxiDecerr : AxiOkay);
    endcase
  endfunction

  // The fault carries the last beat's error, else the first error of the line
  function automatic logic [1:0] line_resp(pc_t pc);
    logic [1:0] first;
    first = AxiOkay;
    for (int beat = 0; beat < 4; beat++) begin
      if (first == AxiOkay) first = beat_resp({pc[31:7], 7'd0}, beat);
    end
    return (beat_resp({pc[31:7], 7'd0}, 3) != AxiOkay) ? beat_resp({pc[31:7], 7'd0}, 3) : first;
  endfunction

  // ---------------------------------------------------------------------------
  // Fill model
  // ---------------------------------------------------------------------------

  typedef struct {
    bit  busy;
    pc_t line;
    int  gen;
    int  ready_at;
    int  beat;
  } fill_t;

  fill_t fills[4];
  int cycle = 0;
  int outstanding = 0;
  int max_outstanding = 0;
  int fill_count = 0;
  int fill_errors = 0;
  int mixed_back_to_back[4];
  int last_sent = -1;
  int last_sent_beat = -1;
  int force_fill = -1;

  // ---------------------------------------------------------------------------
  // Warp model, standing in for decode and the divergence unit
  // ---------------------------------------------------------------------------

  typedef enum int {
    WarpIdle,
    WarpFetching,
    WarpHold
  } warp_state_e;

  warp_state_e state[NumWarps];
  pc_t pc[NumWarps];
  int hold[NumWarps];

  int passed = 0;
  int failed = 0;
  int packets = 0;
  int hit_packets = 0;
  int faults = 0;
  int parity_records = 0;
  int inv_count = 0;
  int packets_during_fills = 0;
  int reinits = 0;

  task automatic check(string what, bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic warp_t warp_of(int index);
    return warp_id(slice_t'(index % 4), slot_t'(index / 4));
  endfunction

  function automatic int index_of(warp_t warp);
    return int'(warp[4:0]) * 4 + int'(warp[6:5]);
  endfunction

  function automatic pc_t random_pc();
    if ($urandom_range(0, 39) == 0) return ErrorBase + 8 * $urandom_range(0, ErrorBytes / 8 - 1);
    return CodeBase + 8 * $urandom_range(0, CodeBytes / 8 - 1);
  endfunction

  task automatic send_beat(int f);
    fill_rsp.valid = 1'b1;
    fill_rsp.id = 2'(f);
    fill_rsp.beat = 2'(fills[f].beat);
    fill_rsp.last = (fills[f].beat == 3);
    for (int i = 0; i < 4; i++) begin
      fill_rsp.data[i*64+:64] = word_at(fills[f].line + 32 * fills[f].beat + 8 * i, fills[f].gen);
    end
    fill_rsp.resp = beat_resp(fills[f].line, fills[f].beat);
    if (fill_rsp.resp != AxiOkay) fill_errors++;
    fills[f].beat++;
    if (fills[f].beat == 4) begin
      fills[f].busy = 0;
      outstanding--;
    end
  endtask

  task automatic take_packet(fetch_pkt_t packet);
    int index;
    if (!packet.valid) return;
    index = index_of(packet.warp);
    packets++;
    if (outstanding > 0) packets_during_fills++;
    check("packet for a warp that asked", index < NumWarps && state[index] == WarpFetching);
    if (index >= NumWarps) return;
    check("packet pc", packet.pc == pc[index]);
    check("packet split and width", packet.split == split_t'(index) && packet.width == GangOne);
    check("packet mask", packet.mask == gmask_t'(index + 1));
    if (error_line(pc[index])) begin
      faults++;
      check("fault on an error line", packet.fault && packet.resp == line_resp(pc[index]));
      pc[index] = random_pc();
    end else begin
      check("no fault", !packet.fault);
      check("count", packet.count == (pc[index][3] ? 2'd1 : 2'd2));
      check("first instruction", packet.instr[0] == word_at(pc[index], generation));
      if (!pc[index][3])
        check("second instruction", packet.instr[1] == word_at(pc[index] + 8, generation));
      pc[index] = pc[index] + 8 * packet.count;
      if ($urandom_range(0, 7) == 0) pc[index] = random_pc();
      if (pc[index] == CodeBase + CodeBytes) pc[index] = CodeBase;
    end
    state[index] = WarpHold;
    hold[index]  = $urandom_range(1, 6);
  endtask

  // Parity faults planted in the data banks and the tags
  task automatic flip_data(pc_t target);
    int row;
    for (int way = 0; way < 4; way++) begin
      row = (int'(target[11:7]) * 4 + way) * 4 + int'(target[6:5]);
      if (target[4]) dut.g_bank[1].u_ram.mem[row][3] = ~dut.g_bank[1].u_ram.mem[row][3];
      else dut.g_bank[0].u_ram.mem[row][70] = ~dut.g_bank[0].u_ram.mem[row][70];
    end
  endtask

  task automatic flip_tag(pc_t target);
    dut.tag_q[target[11:7]][$urandom_range(0, 3)].parity ^= 1'b1;
  endtask

  int main_packets = 0;
  int main_fills = 0;
  int quiet_from = -1;
  int inv_cycle = -1;
  bit aim_armed = 0;
  int aim_offset = 2;
  int aim_countdown = 0;
  int aimed[4];

  // ---------------------------------------------------------------------------
  // Parity errors that meet in one cycle
  // ---------------------------------------------------------------------------

  typedef struct {
    pc_t pc;
    int  way;
  } cached_t;

  // Lines held with an OKAY fill, at block 0 of the given bank
  function automatic void cached_lines(bit bank, output cached_t found[$]);
    found.delete();
    for (int set = 0; set < 32; set++) begin
      for (int way = 0; way < 4; way++) begin
        if (dut.tag_valid_q[set][way] && dut.tag_q[set][way].resp == AxiOkay) begin
          found.push_back('{pc: {dut.tag_q[set][way].tag, 5'(set), 2'b00, bank, 4'b0000}, way: way});
        end
      end
    end
  endfunction

  task automatic present(int index, pc_t at);
    warp_t w = warp_of(index);
    ctx[w] = '0;
    ctx[w].valid = 1'b1;
    ctx[w].pc = at;
    ctx[w].split = split_t'(index);
    ctx[w].mask = gmask_t'(index + 1);
    ctx[w].width = GangOne;
    ibuf_empty[w] = 1'b1;
  endtask

  // Runs the planted errors through and returns the records' PCs and the
  // number of cycles with more than one record
  task automatic collect_records(int cycles, output pc_t seen[$], output int shared_cycles);
    seen.delete();
    shared_cycles = 0;
    repeat (cycles) begin
      int in_cycle = 0;
      @(negedge clk);
      ctx = '0;
      ibuf_empty = '0;
      foreach (err[k]) begin
        if (err[k].valid) begin
          seen.push_back(err[k].rec.pc);
          in_cycle++;
        end
      end
      if (in_cycle > 1) shared_cycles++;
    end
  endtask

  task automatic same_cycle_phase();
    cached_t bank0[$];
    cached_t bank1[$];
    cached_t tag_line;
    cached_t data_line;
    cached_t odd_line;
    pc_t seen[$];
    int shared_cycles;
    int row;

    ctx = '0;
    ibuf_empty = '0;
    for (int i = 0; i < 4; i++) begin
      @(negedge clk);
      warp_init = '0;
      warp_init.valid = 1'b1;
      warp_init.warp = warp_of(i);
    end
    @(negedge clk);
    warp_init = '0;
    repeat (20) @(negedge clk);

    // A data error and a tag error in lane 0: the data line is looked up two
    // cycles ahead, so its parity check meets the tag check of the other
    cached_lines(1'b0, bank0);
    check("two cached lines in bank 0", bank0.size() >= 2);
    if (bank0.size() < 2) return;
    data_line = bank0[0];
    tag_line  = bank0[$];
    check("lines in two sets", data_line.pc[11:7] != tag_line.pc[11:7]);
    row = (int'(data_line.pc[11:7]) * 4 + data_line.way) * 4;
    dut.g_bank[0].u_ram.mem[row][70] = ~dut.g_bank[0].u_ram.mem[row][70];
    dut.tag_q[tag_line.pc[11:7]][tag_line.way].parity ^= 1'b1;
    present(0, data_line.pc);
    @(negedge clk);
    ctx = '0;
    ibuf_empty = '0;
    @(negedge clk);
    present(1, tag_line.pc);
    collect_records(12, seen, shared_cycles);
    check($sformatf("tag and data record of one cycle: %0d records", seen.size()),
          seen.size() == 2 && shared_cycles == 1 && data_line.pc inside {seen} &&
          tag_line.pc inside {seen});

    // Tag errors in both lanes at once
    cached_lines(1'b0, bank0);
    cached_lines(1'b1, bank1);
    check("cached lines in both banks", bank0.size() >= 1 && bank1.size() >= 1);
    if (bank0.size() < 1 || bank1.size() < 1) return;
    tag_line = bank0[0];
    odd_line = bank1[$];
    check("lines in two sets", tag_line.pc[11:7] != odd_line.pc[11:7]);
    dut.tag_q[tag_line.pc[11:7]][tag_line.way].parity ^= 1'b1;
    dut.tag_q[odd_line.pc[11:7]][odd_line.way].parity ^= 1'b1;
    present(2, tag_line.pc);
    present(3, odd_line.pc);
    collect_records(12, seen, shared_cycles);
    check($sformatf("tag records of both lanes: %0d records", seen.size()),
          seen.size() == 2 && shared_cycles == 1 && tag_line.pc inside {seen} &&
          odd_line.pc inside {seen});
  endtask

  // A miss meets a quiesce that rises in the cycle of its select or up to
  // five cycles later, with the fill port ready throughout or refusing from
  // the miss until eight cycles into the quiesce. Select, tag check and fill
  // allocation take a cycle each, so a quiesce that rises three or more
  // cycles after the select finds the fill allocated. That fill must be
  // requested and answered, and busy must fall, while quiesce holds. An
  // earlier quiesce must leave the miss with no fill until it ends. Either
  // way the warp gets its instructions once quiesce ends.
  // Takes the fill request at the coming edge if fill_ready is set, and sends
  // one beat of a fill that has waited its latency
  task automatic serve_fills(int latency);
    if (fill_req.valid && fill_ready) begin
      check("fill id free", !fills[fill_req.id].busy);
      fills[fill_req.id].busy = 1;
      fills[fill_req.id].line = fill_req.addr;
      fills[fill_req.id].gen = generation;
      fills[fill_req.id].ready_at = cycle + latency;
      fills[fill_req.id].beat = 0;
      outstanding++;
    end
    fill_rsp = '0;
    for (int f = 0; f < 4 && !fill_rsp.valid; f++) begin
      if (fills[f].busy && fills[f].ready_at <= cycle) send_beat(f);
    end
  endtask

  task automatic quiesce_miss_phase();
    localparam pc_t QuiesceBase = 32'h0008_0000;
    localparam int Latency = 10;
    localparam int Limit = 300;
    warp_t w;
    w = warp_of(0);
    ctx = '0;
    ibuf_empty = '0;
    fill_ready = 1'b1;
    fill_rsp = '0;
    @(negedge clk);
    warp_init.valid = 1'b1;
    warp_init.warp = w;
    @(negedge clk);
    warp_init = '0;

    // Refills of the lines that the parity phase dropped
    for (int wait_cycle = 0; wait_cycle < Limit && (busy || outstanding != 0); wait_cycle++) begin
      @(negedge clk);
      cycle++;
      serve_fills(Latency);
    end
    repeat (4) @(negedge clk);
    for (int blocked = 0; blocked <= 8; blocked += 8) begin
      for (int rise = 0; rise <= 5; rise++) begin
        pc_t target;
        int requests;
        int quiet_requests;
        int step;
        bit got_packet;
        fetch_pkt_t packet;
        target = QuiesceBase + 128 * (rise + blocked) + 16 * (rise % 2);
        requests = 0;
        quiet_requests = 0;
        got_packet = 0;
        check($sformatf("idle before quiesce round %0d/%0d", rise, blocked), !busy && outstanding == 0);

        // Under quiesce, then after it
        for (step = 0; step < 2 * Limit; step++) begin
          bit quiet;
          @(negedge clk);
          cycle++;
          if (step == 0) present(0, target);
          if (step == rise) quiesce = 1'b1;
          quiet = quiesce;
          if (quiet && step >= rise + blocked + 2 && !busy && outstanding == 0) quiesce = 1'b0;
          if (quiet && step == rise + Limit) begin
            check($sformatf("busy falls under quiesce (rise %0d, port refusing %0d cycles)", rise,
                            blocked), 0);
            quiesce = 1'b0;
          end

          // Packets of this cycle
          for (int k = 0; k < 2; k++) begin
            packet = (k == 0) ? fetch : fetch_odd;
            if (!packet.valid) continue;
            check("packet of the quiesce round for its warp", packet.warp == w && !got_packet);
            check($sformatf("no packet under quiesce (rise %0d)", rise), !quiet || step <= rise + 4);
            check("quiesce round packet", packet.pc == target && !packet.fault &&
                  packet.instr[0] == word_at(target, generation));
            got_packet = 1;
            ctx[w] = '0;
            ibuf_empty[w] = 1'b0;
          end

          // Fill port, taken at the coming edge
          fill_ready = blocked == 0 || step < 2 || step >= rise + blocked;
          if (fill_req.valid && fill_ready) begin
            check("quiesce round fill of the missed line", fill_req.addr == {target[31:7], 7'd0});
            requests++;
            if (quiet) quiet_requests++;
          end
          serve_fills(Latency);

          if (got_packet && !quiesce && outstanding == 0 && !busy) break;
        end

        check($sformatf("quiesce round %0d/%0d ended with the warp's packet", rise, blocked),
              got_packet && outstanding == 0 && !busy);
        check($sformatf("one fill in quiesce round %0d/%0d", rise, blocked), requests == 1);
        if (rise <= 2) begin
          check($sformatf("no fill started under quiesce (rise %0d)", rise), quiet_requests == 0);
        end else if (blocked != 0) begin
          check($sformatf("allocated fill requested under quiesce (rise %0d)", rise), quiet_requests == 1);
        end
        fill_ready = 1'b1;
        fill_rsp = '0;
        repeat (2) @(negedge clk);
      end
    end
  endtask

  initial begin
    void'($urandom(32'd4242));
    ctx = '0;
    ibuf_empty = '0;
    quiesce = 1'b0;
    kill = '0;
    warp_init = '0;
    inv_req = 1'b0;
    fill_ready = 1'b0;
    fill_rsp = '0;
    for (int i = 0; i < NumWarps; i++) begin
      state[i] = WarpIdle;
      pc[i] = CodeBase + 8 * $urandom_range(0, 63);
    end
    foreach (fills[f]) fills[f].busy = 0;

    repeat (4) @(negedge clk);
    rst_ni = 1'b1;

    // The invalidates aimed at last beats run after the main part, because
    // each one refills the cache and would thin out its packets
    for (cycle = 0; cycle < Cycles + AimCycles; cycle++) begin
      @(negedge clk);
      if (cycle == Cycles) begin
        main_packets = packets;
        main_fills   = fill_count;
      end

      // Outputs of this cycle
      take_packet(fetch);
      take_packet(fetch_odd);
      check("lane 0 carries bank 0", !fetch.valid || !fetch.pc[4]);
      check("lane 1 carries bank 1", !fetch_odd.valid || fetch_odd.pc[4]);
      if (fetch.valid && !fetch.fault && outstanding > 0) hit_packets++;
      foreach (err[k]) begin
        if (err[k].valid) begin
          parity_records++;
          check("parity record class", err[k].rec.cls == ErrIcacheParity);
        end
      end
      if (inv_cycle >= 0 && cycle == inv_cycle + 1) check("invalidate done", inv_done);

      // Fill requests, taken at the coming edge
      fill_ready = ($urandom_range(0, 9) < 7);
      if (fill_req.valid && fill_ready) begin
        check("fill id free", !fills[fill_req.id].busy);
        check("fill address aligned", fill_req.addr[6:0] == 0);
        fills[fill_req.id].busy = 1;
        fills[fill_req.id].line = fill_req.addr;
        fills[fill_req.id].gen = generation;
        fills[fill_req.id].ready_at = cycle + $urandom_range(4, 80);
        fills[fill_req.id].beat = 0;
        outstanding++;
        fill_count++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      check("at most four fills", outstanding <= 4);
      check("busy while fills are out", outstanding == 0 || busy);

      // Fill data, one beat per cycle, fills interleaved
      fill_rsp = '0;
      if (force_fill >= 0) send_beat(force_fill);
      force_fill = -1;
      begin
        int start;
        start = $urandom_range(0, 3);
        for (int k = 0; k < 4; k++) begin
          int f;
          f = (start + k) % 4;
          if (fill_rsp.valid || !fills[f].busy || fills[f].ready_at > cycle) continue;
          if ($urandom_range(0, 3) == 0) continue;
          send_beat(f);
        end
      end

      // Last beats right behind an error beat 2 of a line with two errors
      if (fill_rsp.valid && fill_rsp.last && last_sent == int'(fill_rsp.id) && last_sent_beat == 2) begin
        mixed_back_to_back[fills[fill_rsp.id].line[8:7]] += error_line(fills[fill_rsp.id].line);
      end
      last_sent = fill_rsp.valid ? int'(fill_rsp.id) : -1;
      last_sent_beat = int'(fill_rsp.beat);

      // A warp placed again while it waits for a fill stops waiting. The
      // fetch model keeps its context, so it simply looks up again.
      if (warp_init.valid) begin
        check("init clears the fill wait", !dut.waiting_q[warp_init.warp]);
        reinits++;
      end
      warp_init = '0;
      if (cycle % 700 == 350) begin
        for (int i = 0; i < NumWarps && !warp_init.valid; i++) begin
          if (dut.waiting_q[warp_of(i)] && dut.waiting_d[warp_of(i)]) begin
            warp_init.valid = 1'b1;
            warp_init.warp  = warp_of(i);
          end
        end
      end

      // Quiesce window: no new lookups, fills drain
      quiesce = (cycle >= 20000 && cycle < 21000);
      if (cycle == 20000) quiet_from = cycle;
      if (quiesce && cycle > 20010) begin
        check("no fetch under quiesce", !fetch.valid && !fetch_odd.valid);
      end
      if (cycle == 20999) check("idle after quiesce", !busy && outstanding == 0);

      // Invalidate with new memory contents, at two fixed cycles and aimed at
      // a last beat, from the cycle before it to two cycles after
      inv_req = 1'b0;
      if (cycle == 12000 || cycle == 30000) inv_req = 1'b1;
      if (aim_countdown > 0) begin
        aim_countdown--;
        if (aim_countdown == 0) begin
          inv_req = 1'b1;
          aimed[aim_offset+1]++;
        end
      end else if (aim_armed) begin
        if (aim_offset < 0) begin
          for (int f = 0; f < 4 && aim_armed; f++) begin
            if (fills[f].busy && fills[f].beat == 3 && fills[f].ready_at <= cycle + 1) begin
              force_fill = f;
              inv_req = 1'b1;
              aimed[0]++;
              aim_armed = 0;
            end
          end
        end else if (fill_rsp.valid && fill_rsp.last) begin
          aim_armed = 0;
          if (aim_offset == 0) begin
            inv_req = 1'b1;
            aimed[1]++;
          end else begin
            aim_countdown = aim_offset;
          end
        end
      end
      if (cycle >= Cycles && cycle % 400 == 100) begin
        aim_armed  = 1;
        aim_offset = (aim_offset == 2) ? -1 : aim_offset + 1;
      end
      if (inv_req) begin
        inv_cycle = cycle;
        inv_count++;
        generation++;
      end

      // Parity faults
      if (cycle % 2500 == 1234) flip_data(pc[$urandom_range(0, NumWarps-1)]);
      if (cycle % 3000 == 2345) flip_tag(pc[$urandom_range(0, NumWarps-1)]);

      // Contexts
      for (int i = 0; i < NumWarps; i++) begin
        warp_t w;
        w = warp_of(i);
        if (state[i] == WarpHold) begin
          hold[i]--;
          if (hold[i] == 0) state[i] = WarpIdle;
        end
        if (state[i] == WarpIdle && $urandom_range(0, 3) != 0) state[i] = WarpFetching;
        ctx[w].valid = (state[i] == WarpFetching);
        ctx[w].pc = pc[i];
        ctx[w].split = split_t'(i);
        ctx[w].mask = gmask_t'(i + 1);
        ctx[w].width = GangOne;
        ctx[w].stop_valid = 1'b0;
        ibuf_empty[w] = (state[i] == WarpFetching);
      end
    end

    same_cycle_phase();
    quiesce_miss_phase();

    check("four fills outstanding at once", max_outstanding == 4);
    check("last beat right behind SLVERR then DECERR", mixed_back_to_back[1] > 0);
    check("last beat right behind DECERR then SLVERR", mixed_back_to_back[2] > 0);
    foreach (aimed[k]) check($sformatf("invalidates aimed at last beat %0d", k - 1), aimed[k] >= 5);
    check("warps placed again while waiting", reinits > 10);
    check("hits served while fills are out", packets_during_fills > 100);
    check("fill errors delivered as faults", fill_errors > 0 && faults > 0);
    check("parity errors recorded", parity_records >= 4);
    check("enough packets", main_packets > 20000);
    check("hits outnumber fills", main_packets > 4 * main_fills);
    $display("packets %0d fills %0d faults %0d parity %0d max fills %0d", packets, fill_count,
             faults, parity_records, max_outstanding);
    $display("mixed errors back to back %0d %0d, aimed invalidates %0d %0d %0d %0d",
             mixed_back_to_back[1], mixed_back_to_back[2], aimed[0], aimed[1], aimed[2], aimed[3]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "I-cache test failed");
    $finish(0);
  end

endmodule
