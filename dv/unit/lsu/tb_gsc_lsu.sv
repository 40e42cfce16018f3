// Load-store unit testbench with an AXI L2 model and a program-order memory model
module tb_gsc_lsu;

  import gsc_pkg::*;
  import gsc_tb_secded_pkg::*;

  localparam int unsigned Warps = 44;
  localparam int unsigned RandomInstrs = 4000;
  localparam logic [31:0] GlobalBase = 32'h1000_0000;
  localparam logic [31:0] RegionBytes = 32'h1000;
  localparam logic [31:0] FillBase = 32'h8000_0000;
  localparam int unsigned SmemWarpBytes = 512;
  // Lines above every warp's region, which random traffic never touches
  localparam logic [31:0] FreshBase = GlobalBase + Warps * RegionBytes;

  logic   clk = 1'b0;
  logic   rst_ni = 1'b1;
  longint cycle = 0;

  always #5 clk = ~clk;

  // DUT
  ord_group_t                  ord;
  logic                        ready;
  cta_info_t   [  MaxCtas-1:0] cta_info;
  kill_t                       kill;
  wb_t         [MaxSlices-1:0] wb;
  logic        [MaxSlices-1:0] wb_ready;
  warp_vec_t                   mem_pass;
  lsplit_res_t                 lsplit;
  bar_arrive_t                 bar_arrive;
  fault_t                      fault;
  smem_clear_t                 smem_clear;
  logic                        smem_clear_done;
  logic                        inv_req;
  logic                        inv_done;
  ifill_req_t                  fill_req;
  logic                        fill_ready;
  ifill_rsp_t                  fill_rsp;
  axi_req_t                    axi_req;
  axi_rsp_t                    axi_rsp;
  logic        [  MaxCtas-1:0] cta_busy;
  logic        [  MaxCtas-1:0] kill_req;
  err_evt_t                    err;
  err_evt_t                    line_err;
  err_evt_t                    target_err;
  err_evt_t                    wdata_err;
  err_evt_t                    kill_err;
  logic        [         15:0] watchdog_limit = 16'd4096;
  axi_stall_t                  stall_err;
  logic                        idle;

  gsc_lsu #(
      .Cfg      (GscFullCfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) dut (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .ord_i            (ord),
      .ready_o          (ready),
      .cta_info_i       (cta_info),
      .kill_i           (kill),
      .wb_o             (wb),
      .wb_ready_i       (wb_ready),
      .mem_pass_o       (mem_pass),
      .lsplit_o         (lsplit),
      .bar_arrive_o     (bar_arrive),
      .fault_o          (fault),
      .smem_clear_i     (smem_clear),
      .smem_clear_done_o(smem_clear_done),
      .inv_req_i        (inv_req),
      .inv_done_o       (inv_done),
      .fill_req_i       (fill_req),
      .fill_ready_o     (fill_ready),
      .fill_rsp_o       (fill_rsp),
      .axi_req_o        (axi_req),
      .axi_rsp_i        (axi_rsp),
      .cta_busy_o       (cta_busy),
      .kill_req_o       (kill_req),
      .err_o            (err),
      .line_err_o       (line_err),
      .target_err_o     (target_err),
      .wdata_err_o      (wdata_err),
      .kill_err_o       (kill_err),
      .watchdog_limit_i (watchdog_limit),
      .stall_err_o      (stall_err),
      .idle_o           (idle)
  );

  // Check bookkeeping
  int passed = 0;
  int failed = 0;

  // A case listed in dv/known_failing.txt reports its failed checks as known
  // failures, which do not fail the testbench
  string case_name = "";
  bit case_known = 0;
  int case_failed = 0;
  int known_failed = 0;
  bit known_cases[string];
  bit cases_run[string];

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else if (case_known) begin
      known_failed++;
      case_failed++;
      if (case_failed <= 10) $display("KNOWN FAIL @%0d: %s", cycle, what);
    end else begin
      failed++;
      case_failed++;
      if (failed < 30) $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  // Lines "unit-lsu tb_gsc_lsu CASE # reason" of the list given by +known_failing
  task automatic read_known_failing();
    string path;
    string line;
    int fd;
    if (!$value$plusargs("known_failing=%s", path)) begin
      check(0, "known failure list given with +known_failing=FILE");
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(0, $sformatf("known failure list %s opens", path));
      return;
    end
    forever begin
      string words[$];
      int start;
      int cut;
      if ($fgets(line, fd) == 0) break;
      cut = line.len();
      for (int i = line.len() - 1; i >= 0; i--) if (line[i] == "#") cut = i;
      start = -1;
      for (int i = 0; i <= cut; i++) begin
        byte character;
        character = (i < cut) ? line[i] : " ";
        if (character inside {" ", "\t", "\n", 8'h0d}) begin
          if (start >= 0) words.push_back(line.substr(start, i - 1));
          start = -1;
        end else if (start < 0) begin
          start = i;
        end
      end
      if (words.size() < 2 || words[0] != "unit-lsu" || words[1] != "tb_gsc_lsu") continue;
      check(words.size() == 3, $sformatf(
            "known failure line of tb_gsc_lsu names one case (%0d words)", words.size()));
      if (words.size() == 3) known_cases[words[2]] = 1;
    end
    $fclose(fd);
  endtask

  task automatic begin_case(string name);
    case_name = name;
    case_known = known_cases.exists(name);
    case_failed = 0;
    cases_run[name] = 1;
  endtask

  task automatic end_case();
    if (case_known && case_failed > 0) begin
      $display("KNOWN FAIL %s: %0d checks failed (dv/known_failing.txt)", case_name, case_failed);
    end else if (case_known) begin
      $display("%s passes but is listed in dv/known_failing.txt", case_name);
    end
    case_name  = "";
    case_known = 0;
  endtask

  function automatic logic [31:0] initial_word(logic [31:0] addr);
    return (addr * 32'h9e37_79b1) ^ 32'h5a5a_0f0f;
  endfunction

  // L2 model: memory, random latency, reordering across IDs, backpressure
  logic [31:0] l2_mem            [logic [31:0]];
  logic        read_poison       [logic [31:0]];
  logic        write_poison      [logic [31:0]];
  int          ar_ready_pct = 70;
  int          r_pct = 80;
  int          aw_ready_pct = 70;
  int          w_ready_pct = 70;
  int          b_pct = 70;
  int          latency_min = 10;
  int          latency_max = 120;
  int          wb_ready_pct = 80;

  typedef struct {
    int unsigned id;
    logic [31:0] addr;
    longint      ready_at;
    int          beat;
  } read_t;

  typedef struct {
    logic [31:0] addr;
    longint      ready_at;
    logic [1:0]  resp;
  } bresp_t;

  read_t                    reads                      [  $];
  bit                       read_busy                  [128];
  int                       reads_outstanding = 0;
  int                       max_reads_outstanding = 0;
  int                       data_reads_outstanding = 0;
  int                       max_data_reads = 0;
  logic   [           31:0] aw_queue                   [  $];
  logic   [AxiDataBits-1:0] w_data                     [  $];
  logic   [AxiStrbBits-1:0] w_strb                     [  $];
  bresp_t                   b_queue                    [  $];
  int                       writes_outstanding = 0;
  int                       max_writes_outstanding = 0;
  int                       ar_count = 0;
  int                       data_read_count = 0;
  int                       r_last_count = 0;
  int                       aw_count = 0;
  int                       b_count = 0;
  bit                       r_pending = 0;
  int                       r_index;
  int                       ar_per_line                [logic [31:0]];
  int unsigned              ar_ids                     [logic [31:0]][$];
  int unsigned              ar_order                   [  $];
  int                       aw_per_line                [logic [31:0]];
  int                       w_beat_count = 0;
  longint                   first_aw_cycle = -1;
  longint                   last_w_cycle = 0;

  function automatic logic [31:0] l2_read(logic [31:0] addr);
    if (l2_mem.exists(addr)) return l2_mem[addr];
    return initial_word(addr);
  endfunction

  task automatic l2_step();
    // Read address
    if (axi_req.ar_valid && axi_rsp.ar_ready) begin
      read_t request;
      check(!read_busy[axi_req.ar.id], $sformatf(
            "read ID %0d reused while outstanding", axi_req.ar.id));
      check(
          axi_req.ar.len == 3 && axi_req.ar.size == 5 && axi_req.ar.burst == AxiBurstIncr &&
                axi_req.ar.addr[6:0] == 0,
          "read burst shape");
      read_busy[axi_req.ar.id] = 1;
      request.id = axi_req.ar.id;
      request.addr = axi_req.ar.addr;
      request.ready_at = cycle + $urandom_range(latency_max, latency_min);
      request.beat = 0;
      reads.push_back(request);
      reads_outstanding++;
      ar_count++;
      if (axi_req.ar.id < 64) data_read_count++;
      if (ar_per_line.exists(axi_req.ar.addr)) ar_per_line[axi_req.ar.addr]++;
      else ar_per_line[axi_req.ar.addr] = 1;
      ar_ids[axi_req.ar.addr].push_back(axi_req.ar.id);
      ar_order.push_back(axi_req.ar.id);
      if (axi_req.ar.id < 64) data_reads_outstanding++;
      if (reads_outstanding > max_reads_outstanding) max_reads_outstanding = reads_outstanding;
      if (data_reads_outstanding > max_data_reads) max_data_reads = data_reads_outstanding;
    end

    // Read data, one beat of any ready burst
    if (r_pending) begin
      check(axi_req.r_ready, "read data not accepted");
      reads[r_index].beat++;
      if (reads[r_index].beat == 4) begin
        read_busy[reads[r_index].id] = 0;
        reads_outstanding--;
        if (reads[r_index].id < 64) data_reads_outstanding--;
        r_last_count++;
        reads.delete(r_index);
      end
      r_pending = 0;
    end
    axi_rsp.r_valid <= 1'b0;
    if ($urandom_range(99) < r_pct) begin
      int ready_list[$];
      foreach (reads[index]) if (reads[index].ready_at <= cycle) ready_list.push_back(index);
      if (ready_list.size() != 0) begin
        axi_r_t beat;
        r_index = ready_list[$urandom_range(ready_list.size()-1)];
        beat.id = axi_id_t'(reads[r_index].id);
        for (int word = 0; word < 8; word++) begin
          beat.data[word*32+:32] =
              l2_read(reads[r_index].addr + reads[r_index].beat * 32 + word * 4);
        end
        beat.resp = (read_poison.exists(reads[r_index].addr) && reads[r_index].beat == 1) ?
            AxiSlverr : AxiOkay;
        beat.last = reads[r_index].beat == 3;
        axi_rsp.r <= beat;
        axi_rsp.r_valid <= 1'b1;
        r_pending = 1;
      end
    end

    // Write address and data
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      check(
          axi_req.aw.id == AxiWriteId && axi_req.aw.len == 3 && axi_req.aw.size == 5 &&
                axi_req.aw.addr[6:0] == 0,
          "write burst shape");
      aw_queue.push_back(axi_req.aw.addr);
      aw_count++;
      if (aw_per_line.exists(axi_req.aw.addr)) aw_per_line[axi_req.aw.addr]++;
      else aw_per_line[axi_req.aw.addr] = 1;
      if (first_aw_cycle < 0) first_aw_cycle = cycle;
      writes_outstanding++;
      if (writes_outstanding > max_writes_outstanding) max_writes_outstanding = writes_outstanding;
    end
    if (axi_req.w_valid && axi_rsp.w_ready) begin
      w_data.push_back(axi_req.w.data);
      w_strb.push_back(axi_req.w.strb);
      w_beat_count++;
      last_w_cycle = cycle;
      check(axi_req.w.last == (w_data.size() % 4 == 0), "write last beat");
    end
    if (aw_queue.size() != 0 && w_data.size() >= 4) begin
      bresp_t response;
      logic [31:0] addr;
      addr = aw_queue.pop_front();
      for (int beat = 0; beat < 4; beat++) begin
        logic [AxiDataBits-1:0] data;
        logic [AxiStrbBits-1:0] strb;
        data = w_data.pop_front();
        strb = w_strb.pop_front();
        for (int word = 0; word < 8; word++) begin
          logic [31:0] word_addr;
          logic [31:0] value;
          word_addr = addr + beat * 32 + word * 4;
          value = l2_read(word_addr);
          for (int byte_index = 0; byte_index < 4; byte_index++) begin
            if (strb[word*4+byte_index]) value[byte_index*8+:8] = data[word*32+byte_index*8+:8];
          end
          if (!write_poison.exists(addr)) l2_mem[word_addr] = value;
        end
      end
      response.addr = addr;
      response.ready_at = cycle + $urandom_range(latency_max, latency_min);
      response.resp = write_poison.exists(addr) ? AxiSlverr : AxiOkay;
      b_queue.push_back(response);
    end

    // Write responses in order
    if (axi_rsp.b_valid) check(axi_req.b_ready, "write response refused");
    if (axi_rsp.b_valid && axi_req.b_ready) begin
      void'(b_queue.pop_front());
      writes_outstanding--;
      b_count++;
    end
    if (!(axi_rsp.b_valid && !axi_req.b_ready)) begin
      axi_rsp.b_valid <= 1'b0;
      if (b_queue.size() != 0 && !(axi_rsp.b_valid && axi_req.b_ready && b_queue.size() == 0) &&
          b_queue[0].ready_at <= cycle && $urandom_range(
              99
          ) < b_pct) begin
        axi_rsp.b_valid <= 1'b1;
        axi_rsp.b.id <= AxiWriteId;
        axi_rsp.b.resp <= b_queue[0].resp;
      end
    end

    axi_rsp.ar_ready <= $urandom_range(99) < ar_ready_pct;
    axi_rsp.aw_ready <= $urandom_range(99) < aw_ready_pct;
    axi_rsp.w_ready  <= $urandom_range(99) < w_ready_pct;
  endtask

  // Warps: four gangs of four, eight gangs of two, 32 single warps
  typedef struct {
    slot_t  slot;
    smask_t group;
    cta_t   cta;
    logic   precise;
    smask_t waiting;        // members still owed a memory pass
    logic   faulted;
    int     index_in_cta;
    int     pending_loads;
  } warp_t_tb;

  warp_t_tb warps[Warps];

  function automatic int base_slice(smask_t group);
    for (int slice = 0; slice < 4; slice++) if (group[slice]) return slice;
    return 0;
  endfunction

  function automatic int group_lanes(smask_t group);
    return 8 * $countones(group);
  endfunction

  initial begin
    int count;
    count = 0;
    for (int slot = 0; slot < 4; slot++) begin
      warps[count] = '{
          slot: slot_t'(slot),
          group: 4'b1111,
          cta: 0,
          precise: 1,
          waiting: 0,
          faulted: 0,
          index_in_cta: slot,
          pending_loads: 0
      };
      count++;
    end
    for (int slot = 4; slot < 8; slot++) begin
      for (int half = 0; half < 2; half++) begin
        warps[count] = '{
            slot: slot_t'(slot),
            group: half ? 4'b1100 : 4'b0011,
            cta: 1,
            precise: 0,
            waiting: 0,
            faulted: 0,
            index_in_cta: (slot - 4) * 2 + half,
            pending_loads: 0
        };
        count++;
      end
    end
    for (int slot = 8; slot < 16; slot++) begin
      for (int slice = 0; slice < 4; slice++) begin
        warps[count] = '{
            slot: slot_t'(slot),
            group: smask_t'(1 << slice),
            cta: slot < 12 ? 2 : 3,
            precise: slot >= 12,
            waiting: 0,
            faulted: 0,
            index_in_cta: ((slot - 8) % 4) * 4 + slice,
            pending_loads: 0
        };
        count++;
      end
    end
  end

  function automatic logic [31:0] global_region(int warp);
    return GlobalBase + warp * RegionBytes;
  endfunction

  // One line per lone warp of CTA 2, each in an L1 set of its own
  function automatic logic [31:0] hit_line(int warp);
    return global_region(warp) + 3968 - 128 * ((warp - 12) / 2);
  endfunction

  function automatic logic [31:0] smem_region(int warp);
    return warps[warp].index_in_cta * SmemWarpBytes;
  endfunction

  // Expected memories and results
  logic [31:0] model_global[logic [31:0]];
  logic [31:0] model_shared[int][logic [31:0]];

  function automatic logic [31:0] model_global_read(logic [31:0] addr);
    if (model_global.exists(addr)) return model_global[addr];
    return initial_word(addr);
  endfunction

  function automatic logic [31:0] model_shared_read(int cta, logic [31:0] addr);
    if (model_shared.exists(cta) && model_shared[cta].exists(addr)) return model_shared[cta][addr];
    return 32'd0;
  endfunction

  typedef struct {
    lmask_t      mask;
    logic [31:0] data[8];
    int          load;
  } expect_wb_t;

  expect_wb_t expected_wb           [int];
  int         expected_wb_count = 0;

  // A fault halts the warp's whole group unless a group is given, and its
  // record names the warp's leader unless a record warp is given
  typedef struct {
    err_class_e  cls;
    logic [31:0] addr;
    logic [4:0]  lane;
    int          warp;
    smask_t      group;
    int          rec_warp;
  } expect_fault_t;

  expect_fault_t expected_faults       [$];
  err_class_e    expected_errors       [$];
  err_evt_t      expected_parity       [$];
  int            inv_done_count = 0;
  int            writes_after_kill = 0;
  bit            ar_valid_before = 0;
  bit            aw_valid_before = 0;
  int            killed_cta = -1;
  int            clear_done_count = 0;
  int            clears_before;
  int            ar_ready_before;

  int     busy_samples = 0;
  logic [31:0] shared_before[8];
  int     same_cycle_marks = 0;
  int     back_to_back_merges = 0;
  bit     allocated_last = 0;
  logic [24:0] watch_line = '1;
  longint watch_store = -1;
  longint watch_drain = -1;
  int     kill_req_count[MaxCtas];
  logic [31:0] aw_at_kill = '1;
  bit     aw_at_kill_used = 0;
  int     late_killed_writes = 0;
  int     late_killed_smem = 0;
  int     queue_full_cycles = 0;
  int     queue_full_pops = 0;
  int     queue_killed_spare = 0;

  function automatic int cta_of_addr(logic [31:0] addr);
    if (addr < GlobalBase || addr >= GlobalBase + Warps * RegionBytes) return -1;
    return int'(warps[(addr-GlobalBase)/RegionBytes].cta);
  endfunction

  function automatic bit killed_region(logic [31:0] addr);
    if (killed_cta < 0 || addr < GlobalBase) return 0;
    return warps[(addr-GlobalBase)/RegionBytes].cta == cta_t'(killed_cta);
  endfunction
  int     expected_bars[$];
  longint bar_earliest [$];

  function automatic int wb_key(int slice, slot_t slot, reg_t rd);
    return (slice << 16) | (int'(slot) << 8) | int'(rd);
  endfunction

  // One instruction of a warp, lanes indexed by group lane
  typedef struct {
    op_e         op;
    reg_t        rd;
    logic [31:0] imm;
    logic        imm_b;
    logic [31:0] mask;
    logic [31:0] a[32];
    logic [31:0] b[32];
    bit          lsplit;
  } instr_tb_t;

  // Loads with results, for the order of writebacks, passes and decisions
  typedef struct {
    int     warp;
    reg_t   rd;
    bit     marked;
    smask_t members;
    smask_t written;
    longint decided;
    bit     split;
    longint wb_start[4];
    longint passed[4];
  } load_track_t;

  load_track_t loads[int];
  int          load_count = 0;

  // Decisions owed, in LSU order. The expected split is 0 or 1, or -1 where
  // the testbench does not model the L1 contents.
  typedef struct {
    int warp;
    int load;
    int split;
  } expect_lsplit_t;

  expect_lsplit_t expected_lsplits[$];
  int             next_split = -1;
  int             last_load;
  int             decisions = 0;

  ord_group_t next_ord;
  bit         next_ord_valid = 0;

  // Added to the PC of every instruction sent while it is nonzero, so that a
  // record can name one instruction among those of its warp
  logic [31:0] pc_offset = '0;

  // Shared range reference: the wrapped address against the CTA's size
  function automatic bit smem_inside(cta_t cta, logic [31:0] addr);
    return longint'(addr) < longint'(cta_info[cta].smem_bytes);
  endfunction

  // Builds the group and the expectations, in program order
  function automatic void issue(int warp, instr_tb_t instr);
    ord_group_t group;
    int base;
    int lanes;
    logic [31:0] addr[32];
    bit fault_lane[32];
    int first_fault;
    logic [31:0] result[32];
    bit write_result;
    base = base_slice(warps[warp].group);
    lanes = group_lanes(warps[warp].group);
    group = '0;
    group.valid = 1'b1;
    group.slot = warps[warp].slot;
    group.group = warps[warp].group;
    for (int member = 0; member < lanes / 8; member++) begin
      int slice;
      slice = base + member;
      group.lane[slice].valid = 1'b1;
      group.lane[slice].slot = warps[warp].slot;
      group.lane[slice].cta = warps[warp].cta;
      group.lane[slice].pc = 32'h100 + warp * 8 + pc_offset;
      group.lane[slice].mask = instr.mask[member*8+:8];
      group.lane[slice].dec.op = instr.op;
      group.lane[slice].dec.pipe = PipeMem;
      group.lane[slice].dec.rd = instr.rd;
      group.lane[slice].dec.wr_rd = instr.op inside {OpLdg, OpLds, OpShfIdx, OpShfUp, OpShfDn,
                                                     OpShfXor};
      group.lane[slice].dec.imm = instr.imm;
      group.lane[slice].dec.imm_b = instr.imm_b;
      group.lane[slice].dec.lsplit = instr.lsplit;
      for (int lane = 0; lane < 8; lane++) begin
        group.lane[slice].a[lane] = instr.a[member*8+lane];
        group.lane[slice].b[lane] = instr.b[member*8+lane];
      end
    end
    next_ord = group;
    next_ord_valid = 1;

    // Address check
    first_fault = -1;
    for (int lane = 0; lane < lanes; lane++) begin
      addr[lane] = instr.a[lane] + instr.imm;
      fault_lane[lane] = 0;
      if (instr.mask[lane] && instr.op inside {OpLdg, OpStg, OpLds, OpSts}) begin
        if (addr[lane][1:0] != 0) fault_lane[lane] = 1;
        if (instr.op inside {OpLds, OpSts} && !smem_inside(warps[warp].cta, addr[lane])) begin
          fault_lane[lane] = 1;
        end
      end
      if (fault_lane[lane] && first_fault < 0) first_fault = lane;
    end
    if (first_fault >= 0) begin
      expect_fault_t expected;
      expected.cls  = addr[first_fault][1:0] != 0 ? ErrMisaligned : ErrSmemRange;
      expected.addr = addr[first_fault];
      expected.lane = 5'(first_fault);
      expected.warp = warp;
      expected.group = '0;
      expected.rec_warp = -1;
      expected_faults.push_back(expected);
      warps[warp].faulted = 1;
      return;
    end

    if (instr.op != OpBar) warps[warp].waiting = warps[warp].group;
    write_result = 0;
    unique case (instr.op)
      OpLdg: begin
        write_result = 1;
        for (int lane = 0; lane < lanes; lane++) result[lane] = model_global_read(addr[lane]);
      end
      OpStg: begin
        for (int lane = 0; lane < lanes; lane++) begin
          if (instr.mask[lane]) model_global[addr[lane]] = instr.b[lane];
        end
      end
      OpLds: begin
        write_result = 1;
        for (int lane = 0; lane < lanes; lane++) begin
          result[lane] = model_shared_read(warps[warp].cta, addr[lane]);
        end
      end
      OpSts: begin
        for (int lane = 0; lane < lanes; lane++) begin
          if (instr.mask[lane]) model_shared[warps[warp].cta][addr[lane]] = instr.b[lane];
        end
      end
      OpBar: begin
        expected_bars.push_back(warp);
      end
      default: begin
        write_result = 1;
        for (int lane = 0; lane < lanes; lane++) begin
          longint operand;
          longint source;
          bit inside_group;
          operand = instr.imm_b ? instr.imm : instr.b[lane];
          unique case (instr.op)
            OpShfIdx: source = operand;
            OpShfUp:  source = lane - operand;
            OpShfDn:  source = lane + operand;
            default:  source = lane ^ operand;
          endcase
          inside_group = source >= 0 && source < lanes;
          if (inside_group && instr.mask[source]) result[lane] = instr.a[source];
          else result[lane] = instr.a[lane];
        end
      end
    endcase

    if (write_result) begin
      load_track_t track;
      warps[warp].pending_loads++;
      track.warp = warp;
      track.rd = instr.rd;
      track.marked = instr.lsplit && instr.op == OpLdg;
      track.members = '0;
      track.written = '0;
      track.decided = -1;
      track.split = 0;
      for (int slice = 0; slice < 4; slice++) begin
        track.wb_start[slice] = -1;
        track.passed[slice]   = -1;
      end
      for (int member = 0; member < lanes / 8; member++) begin
        expect_wb_t expected;
        int key;
        key = wb_key(base + member, warps[warp].slot, instr.rd);
        check(!expected_wb.exists(key), "testbench reused a pending destination");
        expected.mask = instr.mask[member*8+:8];
        for (int lane = 0; lane < 8; lane++) expected.data[lane] = result[member*8+lane];
        expected.load = load_count;
        expected_wb[key] = expected;
        expected_wb_count++;
        track.members[base+member] = 1'b1;
      end
      loads[load_count] = track;
      last_load = load_count;
      if (track.marked) begin
        expected_lsplits.push_back('{warp: warp, load: load_count, split: next_split});
      end
      load_count++;
    end
  endfunction

  // Random instruction of one warp
  int rd_counter[Warps];

  function automatic reg_t free_rd(int warp);
    for (int attempt = 0; attempt < 64; attempt++) begin
      reg_t rd;
      rd = reg_t'(rd_counter[warp]++);
      if (!expected_wb.exists(wb_key(base_slice(warps[warp].group), warps[warp].slot, rd))) begin
        return rd;
      end
    end
    return 0;
  endfunction

  function automatic instr_tb_t random_instr(int warp, bit allow_fault);
    instr_tb_t instr;
    int lanes;
    int kind;
    int pattern;
    logic [31:0] region;
    int start;
    int stride;
    lanes = group_lanes(warps[warp].group);
    instr.rd = free_rd(warp);
    instr.imm = 4 * $urandom_range(3);
    instr.imm_b = 0;
    instr.mask = 0;
    for (int lane = 0; lane < lanes; lane++) instr.mask[lane] = $urandom_range(99) < 85;
    if ($urandom_range(9) == 0) instr.mask = lanes == 32 ? '1 : (32'd1 << lanes) - 1;
    kind = $urandom_range(99);
    instr.op = kind < 30 ? OpLdg : kind < 50 ? OpStg : kind < 65 ? OpLds : kind < 80 ? OpSts :
        kind < 98 ? op_e'(OpShfIdx + $urandom_range(3)) : OpBar;
    pattern = $urandom_range(3);
    for (int lane = 0; lane < 32; lane++) begin
      instr.a[lane] = $urandom();
      instr.b[lane] = $urandom();
    end
    if (instr.op inside {OpLdg, OpStg}) begin
      region = global_region(warp);
      start  = $urandom_range(1023);
      stride = pattern == 0 ? 1 : pattern == 1 ? 2 * $urandom_range(40) + 1 : 33;
      for (int lane = 0; lane < lanes; lane++) begin
        int word;
        word = (start + lane * stride) % 1024;
        if (pattern == 3 && instr.op == OpLdg) word = start;
        instr.a[lane] = region + word * 4 - instr.imm;
      end
    end else if (instr.op inside {OpLds, OpSts}) begin
      region = smem_region(warp);
      start  = $urandom_range(127);
      stride = pattern == 0 ? 1 : pattern == 1 ? 32 : 2 * $urandom_range(20) + 1;
      for (int lane = 0; lane < lanes; lane++) begin
        int word;
        word = (start + lane * stride) % 128;
        if (pattern == 3 && instr.op == OpLds) word = start;
        instr.a[lane] = region + word * 4 - instr.imm;
      end
    end else if (instr.op != OpBar) begin
      for (int lane = 0; lane < 32; lane++) begin
        instr.b[lane] = $urandom_range(99) < 80 ? $urandom_range(lanes + 2) :
            ($urandom_range(1) ? 32'hffff_fff0 + $urandom_range(15) : $urandom());
      end
      if ($urandom_range(4) == 0) begin
        instr.imm_b = 1;
        instr.imm   = $urandom_range(lanes);
      end
    end
    instr.lsplit = instr.op == OpLdg && lanes > 8 && $urandom_range(1);
    if (allow_fault && instr.op inside {OpLdg, OpStg, OpLds, OpSts} && $urandom_range(
            49
        ) == 0) begin
      int lane;
      lane = $urandom_range(lanes - 1);
      instr.mask[lane] = 1;
      if (instr.op inside {OpLds, OpSts} && $urandom_range(1)) instr.a[lane] = 8192 + 4 * lane;
      else instr.a[lane] = instr.a[lane] + 2;
    end
    return instr;
  endfunction

  function automatic bit warp_ready(int warp);
    return warps[warp].waiting == 0 && !warps[warp].faulted && !pending_bar(warp);
  endfunction

  // A split-check load is decided before any member is written back. Any
  // other load writes its whole group back at once.
  function automatic void track_writeback(int load, int slice);
    if (!loads.exists(load)) return;
    loads[load].wb_start[slice] = wb_since[slice];
    loads[load].written[slice] = 1'b1;
    if (loads[load].marked) begin
      check(loads[load].decided >= 0 && loads[load].decided <= wb_since[slice], $sformatf(
            "split-check load of warp %0d written back before its decision", loads[load].warp));
    end else if (loads[load].written == loads[load].members) begin
      bit same;
      same = 1;
      for (int other = 0; other < 4; other++) begin
        if (loads[load].members[other] && loads[load].wb_start[other] != wb_since[slice]) same = 0;
      end
      check(same, $sformatf("load of warp %0d written back for the whole group at once",
                            loads[load].warp));
    end
  endfunction

  function automatic bit pending_bar(int warp);
    foreach (expected_bars[index]) if (expected_bars[index] == warp) return 1;
    return 0;
  endfunction

  // Records of the line buffers, target rows and write data, compared whole
  // in the order expected
  err_evt_t expected_records[$];
  err_evt_t kill_records    [$];

  function automatic void check_record(err_evt_t got, string source);
    if (!got.valid) return;
    if (expected_records.size() == 0) begin
      check(0, $sformatf("unexpected %s record class %0d addr %h", source, got.rec.cls,
                         got.rec.addr));
      return;
    end
    check(got == expected_records[0], $sformatf(
          "%s record: class %0d irq %0d warp %h cta %0d lane %0d syndrome %h pc %h addr %h, expected class %0d irq %0d warp %h cta %0d syndrome %h pc %h addr %h",
          source, got.rec.cls, got.irq, got.rec.warp, got.rec.cta, got.rec.lane, got.rec.syndrome,
          got.rec.pc, got.rec.addr, expected_records[0].rec.cls, expected_records[0].irq,
          expected_records[0].rec.warp, expected_records[0].rec.cta,
          expected_records[0].rec.syndrome, expected_records[0].rec.pc,
          expected_records[0].rec.addr));
    void'(expected_records.pop_front());
  endfunction

  // Record expected from the interface specification
  function automatic err_evt_t spec_record(err_class_e cls, int warp, int cta, logic [6:0] syndrome,
                                           logic [31:0] addr);
    err_evt_t record;
    record = '0;
    record.valid = 1'b1;
    record.irq = cls inside {ErrTargetUncorrected, ErrWdataUncorrected};
    record.rec.cls = cls;
    if (warp >= 0) begin
      record.rec.warp = {2'(base_slice(warps[warp].group)), 5'(warps[warp].slot)};
      record.rec.pc = 32'h100 + warp * 8;
    end
    record.rec.cta = cta_t'(cta);
    record.rec.syndrome = syndrome;
    record.rec.addr = addr;
    return record;
  endfunction

  // L1 parity record of a load, from what the testbench sent. The lane counts
  // within the issuing group, and the syndrome is 0 for the tag and 1 + n for
  // word n of the line.
  function automatic err_evt_t parity_record(int warp, logic [31:0] pc, int lane,
                                             logic [6:0] syndrome, logic [31:0] line);
    err_evt_t record;
    record = '0;
    record.valid = 1'b1;
    record.rec.cls = ErrL1Parity;
    record.rec.warp = {2'(base_slice(warps[warp].group)), 5'(warps[warp].slot)};
    record.rec.cta = warps[warp].cta;
    record.rec.lane = 5'(lane);
    record.rec.syndrome = syndrome;
    record.rec.pc = pc;
    record.rec.addr = line;
    return record;
  endfunction

  // Response monitors
  longint wb_since  [4];
  bit     wb_held   [4];
  longint pass_at   [Warps][4];

  task automatic monitor_step();
    for (int slice = 0; slice < 4; slice++) begin
      if (wb[slice].valid && !wb_held[slice]) wb_since[slice] = cycle;
      wb_held[slice] = wb[slice].valid && !wb_ready[slice];
      if (wb[slice].valid && wb_ready[slice]) begin
        int key;
        key = wb_key(slice, wb[slice].slot, wb[slice].rd);
        if (!expected_wb.exists(key)) begin
          check(
              0, $sformatf(
              "unexpected writeback slice %0d slot %0d rd %0d", slice, wb[slice].slot, wb[slice].rd
              ));
        end else begin
          bit good;
          good = wb[slice].mask == expected_wb[key].mask && wb[slice].sb_clear;
          for (int lane = 0; lane < 8; lane++) begin
            if (expected_wb[key].mask[lane] && wb[slice].data[lane] != expected_wb[key].data[lane])
            begin
              good = 0;
              $display("  lane %0d got %h expected %h", lane, wb[slice].data[lane],
                       expected_wb[key].data[lane]);
            end
          end
          check(good, $sformatf(
                "writeback data slice %0d slot %0d rd %0d", slice, wb[slice].slot, wb[slice].rd));
          track_writeback(expected_wb[key].load, slice);
          expected_wb.delete(key);
        end
      end
    end

    for (int warp = 0; warp < Warps; warp++) begin
      for (int slice = 0; slice < 4; slice++) begin
        if (mem_pass[warp_id(slice_t'(slice), warps[warp].slot)] && warps[warp].group[slice]) begin
          // A killed CTA may still see the pass of an instruction dispatched with the kill
          check(warps[warp].waiting[slice] || warps[warp].cta == cta_t'(killed_cta), $sformatf(
                "memory pass with nothing owed, warp %0d", warp));
          warps[warp].waiting[slice] = 0;
          pass_at[warp][slice] = cycle;
        end
      end
    end

    if (lsplit.valid) begin
      int found;
      found = -1;
      foreach (expected_lsplits[index]) begin
        int warp;
        warp = expected_lsplits[index].warp;
        if (found < 0 && lsplit.slot == warps[warp].slot && lsplit.group == warps[warp].group &&
            lsplit.cta == warps[warp].cta) begin
          found = index;
        end
      end
      decisions++;
      if (found < 0) begin
        // A decision may still leave in the cycles in which a kill takes effect
        check(lsplit.cta == cta_t'(killed_cta), $sformatf(
              "unexpected load-split decision, slot %0d group %b", lsplit.slot, lsplit.group));
      end else begin
        expect_lsplit_t expected;
        expected = expected_lsplits[found];
        check(found == 0, "load-split decisions in load order");
        check(expected.split < 0 || lsplit.split == expected.split, $sformatf(
              "load-split decision of warp %0d: split %0d, expected %0d", expected.warp,
              lsplit.split, expected.split));
        if (loads.exists(expected.load)) begin
          loads[expected.load].decided = cycle;
          loads[expected.load].split = lsplit.split;
        end
        expected_lsplits.delete(found);
      end
    end

    if (fault.valid) begin
      int found;
      found = -1;
      foreach (expected_faults[index]) begin
        int warp;
        warp = expected_faults[index].warp;
        if (found < 0 && fault.slot == warps[warp].slot && fault.group == (
            expected_faults[index].group != '0 ? expected_faults[index].group : warps[warp].group))
        begin
          found = index;
        end
      end
      if (found < 0) begin
        check(0, $sformatf("unexpected fault class %0d slot %0d", fault.rec.cls, fault.slot));
      end else begin
        expect_fault_t expected;
        expected = expected_faults[found];
        check(
            fault.rec.cls == expected.cls && fault.rec.addr == expected.addr &&
                  fault.rec.lane == expected.lane && fault.cta == warps[expected.warp].cta &&
                  (expected.rec_warp < 0 || fault.rec.warp == warp_t'(expected.rec_warp)),
            $sformatf(
            "fault record: class %0d addr %h lane %0d, expected %0d %h %0d",
            fault.rec.cls,
            fault.rec.addr,
            fault.rec.lane,
            expected.cls,
            expected.addr,
            expected.lane
            ));
        warps[expected.warp].faulted = 0;
        warps[expected.warp].waiting &= ~fault.group;
        expected_faults.delete(found);
      end
    end

    if (bar_arrive.valid) begin
      int found;
      found = -1;
      foreach (expected_bars[index]) begin
        int warp;
        warp = expected_bars[index];
        if (found < 0 && bar_arrive.slot == warps[warp].slot &&
            bar_arrive.group == warps[warp].group) begin
          found = index;
        end
      end
      if (found < 0) begin
        check(0, "unexpected barrier arrival");
      end else begin
        check(bar_arrive.cta == warps[expected_bars[found]].cta, "barrier arrival CTA");
        if (bar_earliest.size() != 0) begin
          check(cycle >= bar_earliest[0], "barrier arrived before the shared store finished");
          void'(bar_earliest.pop_front());
        end
        expected_bars.delete(found);
      end
    end

    if (err.valid) begin
      if (expected_errors.size() == 0) begin
        check(0, $sformatf("unexpected error event class %0d", err.rec.cls));
      end else begin
        check(err.rec.cls == expected_errors[0] && err.irq ==
              (err.rec.cls inside {ErrSmemUncorrected, ErrRetUncorrected}),
              $sformatf(
              "error event class %0d irq %0d, expected class %0d",
              err.rec.cls,
              err.irq,
              expected_errors[0]
              ));
        void'(expected_errors.pop_front());
      end
    end
    if (err.valid && err.rec.cls == ErrL1Parity) begin
      if (expected_parity.size() == 0) begin
        check(0, "L1 parity record with no expected fields");
      end else begin
        check(err == expected_parity[0], $sformatf(
              "L1 parity record: warp %h cta %0d lane %0d syndrome %0d resp %0d pc %h addr %h, expected warp %h cta %0d lane %0d syndrome %0d pc %h addr %h",
              err.rec.warp, err.rec.cta, err.rec.lane, err.rec.syndrome, err.rec.resp, err.rec.pc,
              err.rec.addr, expected_parity[0].rec.warp, expected_parity[0].rec.cta,
              expected_parity[0].rec.lane, expected_parity[0].rec.syndrome,
              expected_parity[0].rec.pc, expected_parity[0].rec.addr));
        void'(expected_parity.pop_front());
      end
    end
    check_record(line_err, "line buffer");
    check_record(target_err, "target row");
    check_record(wdata_err, "write data");
    if (kill_err.valid) kill_records.push_back(kill_err);
    if (rst_ni) begin
      bit in_flight[MaxCtas];
      foreach (reads[index]) if (cta_of_addr(reads[index].addr) >= 0) in_flight[cta_of_addr(
          reads[index].addr)] = 1;
      foreach (aw_queue[index]) if (cta_of_addr(aw_queue[index]) >= 0) in_flight[cta_of_addr(
          aw_queue[index])] = 1;
      foreach (b_queue[index]) if (cta_of_addr(b_queue[index].addr) >= 0) in_flight[cta_of_addr(
          b_queue[index].addr)] = 1;
      for (int cta = 0; cta < MaxCtas; cta++) begin
        if (in_flight[cta]) begin
          busy_samples++;
          if (!cta_busy[cta]) check(0, $sformatf("CTA %0d idle with AXI traffic outstanding", cta));
        end
        if (kill_req[cta]) kill_req_count[cta]++;
      end
      if (killed_cta >= 0 && axi_req.aw_valid && axi_rsp.aw_ready && killed_region(axi_req.aw.addr))
      begin
        if (axi_req.aw.addr == aw_at_kill && !aw_at_kill_used) aw_at_kill_used = 1;
        else late_killed_writes++;
      end
      if (killed_cta >= 0 && dut.killed[killed_cta] && dut.u_smem.state == 2'd1 &&
          dut.u_smem.instr.cta == cta_t'(killed_cta) && (dut.u_smem.bank_req & dut.u_smem.bank_we) != '0)
      begin
        late_killed_smem++;
      end
    end
    if (dut.u_l1.drain_accept && dut.u_l1.drain_target == 0 && dut.u_l1.u_mshr.mshr_has_way[
        dut.u_l1.drain_mshr] && dut.u_l1.store_marks[dut.u_l1.drain_mshr]) begin
      same_cycle_marks++;
    end
    if (dut.u_l1.merge && allocated_last) back_to_back_merges++;
    if (dut.u_coalesce.queue_full) begin
      queue_full_cycles++;
      if (dut.u_coalesce.pop) queue_full_pops++;
    end
    if (killed_cta >= 0 && dut.killed[killed_cta] &&
        dut.u_coalesce.queue_valid[!dut.u_coalesce.read_index] &&
        dut.u_coalesce.queue[!dut.u_coalesce.read_index].cta == cta_t'(killed_cta)) begin
      queue_killed_spare++;
    end
    if (dut.u_l1.enqueue_write && dut.u_l1.decide.line == watch_line && watch_store < 0) begin
      watch_store = cycle;
    end
    if (dut.u_l1.drain_accept && dut.u_l1.drain_target == 0 &&
        dut.u_l1.u_mshr.mshr_line[dut.u_l1.drain_mshr] == watch_line && watch_drain < 0) begin
      watch_drain = cycle;
    end
    allocated_last = dut.u_l1.allocate;
    if (inv_done) inv_done_count++;
    if (smem_clear_done) clear_done_count++;
    if (rst_ni) begin
      if (axi_req.aw_valid && axi_rsp.aw_ready && killed_region(axi_req.aw.addr)) begin
        writes_after_kill++;
      end
      ar_valid_before = axi_req.ar_valid && !axi_rsp.ar_ready;
      aw_valid_before = axi_req.aw_valid && !axi_rsp.aw_ready;
    end
  endtask

  // Coalescer waiting entry. Each sample is one cycle, and the rules compare
  // it with the cycle before.
  int coalesce_waiting_cycles = 0;
  int coalesce_move_ups = 0;
  int coalesce_ready_low_offers = 0;
  int coalesce_no_lane_arrivals = 0;
  int coalesce_no_lane_behind_held = 0;
  int coalesce_pieces = 0;
  int coalesce_last_pieces = 0;
  int coalesce_kills_while_waiting = 0;
  int coalesce_ready_errors = 0;
  int coalesce_no_lane_waits = 0;
  int coalesce_move_errors = 0;
  bit coalesce_sampled = 0;
  bit coalesce_was_waiting = 0;
  bit coalesce_was_free = 0;
  bit coalesce_was_no_lane = 0;
  bit coalesce_was_kill = 0;

  always @(posedge clk) begin
    if (!rst_ni) begin
      coalesce_sampled = 0;
    end else begin
      bit waiting;
      bit free;
      bit arrival;
      waiting = dut.u_coalesce.waiting_valid;
      free = dut.u_coalesce.held_free;
      arrival = dut.u_coalesce.instr_valid_i && dut.u_coalesce.instr_ready_o;

      // Counts
      if (waiting) coalesce_waiting_cycles++;
      if (waiting && free) coalesce_move_ups++;
      if (dut.u_coalesce.instr_valid_i && !dut.u_coalesce.instr_ready_o) begin
        coalesce_ready_low_offers++;
      end
      if (arrival && dut.u_coalesce.instr_i.mask == '0) begin
        coalesce_no_lane_arrivals++;
        if (dut.u_coalesce.held_valid && !free) coalesce_no_lane_behind_held++;
      end
      if (dut.u_coalesce.issue_o) coalesce_pieces++;
      if (dut.u_coalesce.issue_o && dut.u_coalesce.issue_last_o) coalesce_last_pieces++;
      if (coalesce_sampled && coalesce_was_kill && waiting) coalesce_kills_while_waiting++;

      // Ready is high exactly while the entry is empty
      if (dut.u_coalesce.instr_ready_o == waiting) begin
        if (coalesce_ready_errors == 0)
          $display(
              "@%0d: coalescer ready %0d with waiting entry %0d",
              cycle,
              dut.u_coalesce.instr_ready_o,
              waiting
          );
        coalesce_ready_errors++;
      end

      // The entry moves up with the held instruction's last piece, and only then
      if (waiting && free && !(dut.u_coalesce.issue_o && dut.u_coalesce.issue_last_o)) begin
        if (coalesce_move_errors == 0)
          $display("@%0d: waiting entry moves up with no last piece", cycle);
        coalesce_move_errors++;
      end
      if (coalesce_sampled && coalesce_was_waiting &&
          (coalesce_was_free ? waiting || !dut.u_coalesce.held_valid : !waiting)) begin
        if (coalesce_move_errors == 0)
          $display(
              "@%0d: waiting entry %s",
              cycle,
              coalesce_was_free ? "stayed after the last piece" : "left before the last piece"
          );
        coalesce_move_errors++;
      end

      // A no-lane instruction is dropped in its arrival cycle
      if (coalesce_sampled && coalesce_was_no_lane && waiting) begin
        if (coalesce_no_lane_waits == 0) $display("@%0d: no-lane instruction waits", cycle);
        coalesce_no_lane_waits++;
      end

      coalesce_sampled = 1;
      coalesce_was_waiting = waiting;
      coalesce_was_free = free;
      coalesce_was_no_lane = arrival && !waiting && dut.u_coalesce.instr_i.mask == '0;
      coalesce_was_kill = kill.valid;
    end
  end

  // Instruction fills
  int          fills_sent = 0;
  int          fill_refusals = 0;
  int          fill_beats     [4];
  logic [31:0] fill_addr      [4];
  bit          fill_busy      [4];

  task automatic fill_step(bit allow);
    if (fill_req.valid && fill_ready) begin
      fill_busy[fill_req.id]  = 1;
      fill_addr[fill_req.id]  = fill_req.addr;
      fill_beats[fill_req.id] = 0;
      fills_sent++;
    end
    if (fill_req.valid && !fill_ready) fill_refusals++;
    if (fill_rsp.valid) begin
      bit good;
      good = fill_busy[fill_rsp.id] && fill_rsp.beat == 2'(fill_beats[fill_rsp.id]) &&
          fill_rsp.resp == AxiOkay && fill_rsp.last == (fill_beats[fill_rsp.id] == 3);
      for (int word = 0; word < 8; word++) begin
        if (fill_rsp.data[word*32+:32] != initial_word(
                fill_addr[fill_rsp.id] + fill_beats[fill_rsp.id] * 32 + word * 4
            ))
          good = 0;
      end
      check(good, "instruction fill beat");
      fill_beats[fill_rsp.id]++;
      if (fill_rsp.last) fill_busy[fill_rsp.id] = 0;
    end
    fill_req <= '0;
    if (allow && !(fill_req.valid && !fill_ready) && $urandom_range(99) < 3) begin
      int id;
      id = $urandom_range(3);
      if (!fill_busy[id] && !(fill_req.valid && fill_req.id == 2'(id))) begin
        fill_req.valid <= 1'b1;
        fill_req.id <= 2'(id);
        fill_req.addr <= FillBase + 128 * $urandom_range(255);
      end
    end else if (fill_req.valid && !fill_ready) begin
      fill_req <= fill_req;
    end else if (fill_offer.valid) begin
      fill_req   <= fill_offer;
      fill_offer <= '0;
    end
  endtask

  // Clock-edge driver
  task automatic drive_step();
    ord <= '0;
    if (next_ord_valid) begin
      ord <= next_ord;
      next_ord_valid = 0;
    end
  endtask

  bit fills_allowed = 0;
  ifill_req_t fill_offer = '0;

  always @(posedge clk) begin
    if (rst_ni) begin
      cycle++;
      monitor_step();
      l2_step();
      fill_step(fills_allowed);
      for (int slice = 0; slice < 4; slice++) wb_ready[slice] <= $urandom_range(99) < wb_ready_pct;
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Sends one instruction once the input can take it
  task automatic send(int warp, instr_tb_t instr);
    @(posedge clk);
    while (!(ready && warp_ready(warp))) @(posedge clk);
    issue(warp, instr);
    drive_step();
    @(posedge clk);
    ord <= '0;
  endtask

  function automatic bit any_waiting();
    foreach (warps[warp]) if (warps[warp].waiting != 0) return 1;
    return 0;
  endfunction

  task automatic drain(int limit);
    int waited;
    waited = 0;
    wait_cycles(4);
    while ((expected_wb.size() != 0 || expected_faults.size() != 0 || expected_bars.size() != 0 ||
            expected_lsplits.size() != 0 ||
            !idle || reads.size() != 0 || b_queue.size() != 0 || fill_busy[0] || fill_busy[1] ||
            fill_busy[2] || fill_busy[3] || any_waiting()) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf(
          "drained within %0d cycles (wb %0d faults %0d bars %0d decisions %0d)",
          limit,
          expected_wb.size(),
          expected_faults.size(),
          expected_bars.size(),
          expected_lsplits.size()
          ));
    for (int warp = 0; warp < Warps; warp++) warps[warp].waiting = 0;
  endtask

  function automatic instr_tb_t global_instr(int warp, op_e op, logic [31:0] addr,
                                             logic [31:0] value, logic [31:0] mask);
    instr_tb_t instr;
    instr.op = op;
    instr.rd = free_rd(warp);
    instr.imm = 0;
    instr.imm_b = 0;
    instr.mask = mask;
    for (int lane = 0; lane < 32; lane++) begin
      instr.a[lane] = addr + 4 * lane;
      instr.b[lane] = value + lane;
    end
    return instr;
  endfunction

  // Stored-bit flips
  int shared_word;

  task automatic flip_smem(int word, int bit_index);
    int bank;
    int row;
    bank = word % 32;
    row  = word / 32;
    case (bank)
      7: begin
        dut.u_smem.g_bank[7].u_ram.mem[row][bit_index] = ~dut.u_smem.g_bank[7].u_ram.mem[row][bit_index];
      end
      default: check(0, "testbench flips only bank 7");
    endcase
  endtask

  function automatic logic [38:0] smem_code(int word);
    return dut.u_smem.g_bank[7].u_ram.mem[word/32];
  endfunction

  // A data row holds one beat, word w in bits 32w to 32w + 31, and the flip
  // goes into every way of the set
  // A generate index must be a constant, so each beat gets its own arm
`define TB_FLIP_L1_WAYS(BEAT) \
    begin \
      dut.u_l1.u_array.g_way[0].g_beat[BEAT].u_data.mem[set][bit_index] ^= 1'b1; \
      dut.u_l1.u_array.g_way[1].g_beat[BEAT].u_data.mem[set][bit_index] ^= 1'b1; \
      dut.u_l1.u_array.g_way[2].g_beat[BEAT].u_data.mem[set][bit_index] ^= 1'b1; \
      dut.u_l1.u_array.g_way[3].g_beat[BEAT].u_data.mem[set][bit_index] ^= 1'b1; \
    end

  task automatic flip_l1(int set, int beat, int bit_index);
    case (beat)
      0: `TB_FLIP_L1_WAYS(0)
      2: `TB_FLIP_L1_WAYS(2)
      default: check(0, "testbench flips only beats 0 and 2");
    endcase
  endtask

`undef TB_FLIP_L1_WAYS

  // The tag row holds a 20-bit field per way, with its parity bit on top
  task automatic flip_l1_tags(int set);
    for (int way = 0; way < 4; way++) dut.u_l1.u_array.u_tags.mem[set][20*way+19] ^= 1'b1;
  endtask

  // Streams groups as the ordered path does: a group granted in a cycle
  // with ready high arrives two cycles later
  int         stream_warps [$];
  instr_tb_t  stream_instrs[$];

  task automatic stream(output real groups_per_cycle);
    ord_group_t stage;
    bit stage_valid;
    longint first;
    longint last;
    int count;
    stage_valid = 0;
    count = stream_warps.size();
    first = -1;
    last = 0;
    while (stream_warps.size() != 0 || stage_valid) begin
      @(posedge clk);
      ord <= stage_valid ? stage : '0;
      if (stage_valid) last = cycle;
      stage_valid = 0;
      if (ready && stream_warps.size() != 0 && warp_ready(stream_warps[0])) begin
        issue(stream_warps.pop_front(), stream_instrs.pop_front());
        stage = next_ord;
        stage_valid = 1;
        next_ord_valid = 0;
        if (first < 0) first = cycle;
      end
    end
    @(posedge clk);
    ord <= '0;
    groups_per_cycle = real'(count) / real'(last - first + 1);
  endtask

  // Drops every expectation of a killed CTA, whose results are never written
  function automatic void forget_cta(int cta);
    for (int index = expected_lsplits.size() - 1; index >= 0; index--) begin
      if (warps[expected_lsplits[index].warp].cta == cta_t'(cta)) expected_lsplits.delete(index);
    end
    for (int warp_index = 0; warp_index < Warps; warp_index++) begin
      if (warps[warp_index].cta == cta_t'(cta)) begin
        warps[warp_index].waiting = 0;
        for (int slice = 0; slice < 4; slice++) begin
          if (!warps[warp_index].group[slice]) continue;
          for (int rd = 0; rd < 64; rd++) begin
            expected_wb.delete(wb_key(slice, warps[warp_index].slot, reg_t'(rd)));
          end
        end
        foreach (model_global[addr]) begin
          if (addr >= global_region(warp_index) && addr < global_region(warp_index) + RegionBytes)
            model_global.delete(addr);
        end
      end
    end
  endfunction

  task automatic kill_cta(int cta);
    @(posedge clk);
    kill.valid <= 1'b1;
    kill.cta   <= cta_t'(cta);
    @(posedge clk);
    kill <= '0;
    // The kill takes effect in this cycle. A write whose AWVALID is already up
    // must complete, because AXI allows no withdrawal.
    #1 aw_at_kill = axi_req.aw_valid ? axi_req.aw.addr : '1;
    aw_at_kill_used = 0;
    killed_cta = cta;
    @(posedge clk);
    forget_cta(cta);
  endtask

  // Places the slot again, with a new shared-memory allocation if one is given
  task automatic revive_cta(int cta, int smem_base = -1, int smem_bytes = -1);
    cta_info[cta].valid = 1'b0;
    @(posedge clk);
    if (smem_base >= 0) cta_info[cta].smem_base = 7'(smem_base);
    if (smem_bytes >= 0) cta_info[cta].smem_bytes = 17'(smem_bytes);
    cta_info[cta].valid = 1'b1;
    killed_cta = -1;
  endtask

  task automatic clear_smem(int granule_base, int granule_count);
    smem_clear.valid <= 1'b1;
    smem_clear.granule_base <= granule_base;
    smem_clear.granule_count <= granule_count;
    @(posedge clk);
    smem_clear <= '0;
    while (!smem_clear_done) @(posedge clk);
  endtask

  function automatic instr_tb_t shuffle_instr(int warp);
    instr_tb_t instr;
    instr = global_instr(warp, OpShfXor, 0, 0, 32'hff);
    for (int lane = 0; lane < 32; lane++) begin
      instr.a[lane] = $urandom();
      instr.b[lane] = 1;
    end
    return instr;
  endfunction

  // Load-split cases. Every case reads lines of its own in fresh memory, one
  // line per L1 set, so that a warmed line stays in the L1 until the load.
  int lsplit_case = 0;
  bit warm_line   [int];

  function automatic logic [31:0] case_line(int line);
    return FreshBase + 32'h8000 + lsplit_case * 32'h400 + line * 128;
  endfunction

  // Lone warps of CTA 3 warm the lines
  task automatic warm_lines(int lines[$]);
    foreach (lines[index]) begin
      int warp;
      warp = 40 + index % 4;
      send(warp, global_instr(warp, OpLdg, case_line(lines[index]), 0, 32'hff));
      warm_line[lines[index]] = 1;
    end
    drain(5000);
  endtask

  function automatic void next_lsplit_case();
    lsplit_case++;
    warm_line.delete();
  endfunction

  // Split-check load whose group lane reads a word of line line_of[lane]
  function automatic instr_tb_t gang_load(int warp, int line_of[32], logic [31:0] mask);
    instr_tb_t instr;
    instr = global_instr(warp, OpLdg, 0, 0, mask);
    for (int lane = 0; lane < 32; lane++) instr.a[lane] = case_line(line_of[lane]) + 4 * lane;
    instr.lsplit = 1;
    return instr;
  endfunction

  // Members (by group member) with lanes that all read warm lines, and
  // members with a lane on a cold line
  function automatic void model_hits(int warp, int line_of[32], logic [31:0] mask,
                                     output smask_t hit, output smask_t missed);
    hit = '0;
    missed = '0;
    for (int member = 0; member < group_lanes(warps[warp].group) / 8; member++) begin
      bit has;
      bit cold;
      has  = 0;
      cold = 0;
      for (int lane = member * 8; lane < member * 8 + 8; lane++) begin
        if (mask[lane]) begin
          has = 1;
          if (!warm_line.exists(line_of[lane])) cold = 1;
        end
      end
      if (has && cold) missed[member] = 1'b1;
      else if (has) hit[member] = 1'b1;
    end
  endfunction

  // Sends the load with the decision that the model expects and returns the
  // load's number
  task automatic send_lsplit(int warp, int line_of[32], logic [31:0] mask, output int load,
                             output smask_t hit, output smask_t missed);
    instr_tb_t instr;
    model_hits(warp, line_of, mask, hit, missed);
    instr = gang_load(warp, line_of, mask);
    for (int slice = 0; slice < 4; slice++) pass_at[warp][slice] = -1;
    next_split = hit != '0 && missed != '0;
    send(warp, instr);
    next_split = -1;
    load = last_load;
  endtask

  // A member whose result is never written
  function automatic void forget_member(int load, int member);
    int warp;
    warp = loads[load].warp;
    expected_wb.delete(wb_key(base_slice(warps[warp].group) + member, warps[warp].slot,
                              loads[load].rd));
  endfunction

  // Order of a drained load: members with no missed line (those with no
  // lane included) finish together first, each missing member later, and in
  // precise mode every member's pass follows its own writeback and precedes
  // the writeback of every later member
  task automatic check_member_order(int load, smask_t missed, string what);
    int warp;
    int base;
    longint first;
    warp  = loads[load].warp;
    base  = base_slice(warps[warp].group);
    first = -1;
    check(loads[load].decided >= 0, {what, ": decision sent"});
    for (int slice = 0; slice < 4; slice++) begin
      if (loads[load].written[slice] && !missed[slice-base]) begin
        if (first < 0) first = loads[load].wb_start[slice];
        check(loads[load].wb_start[slice] == first, $sformatf(
              "%s: member %0d written back with the other ready members", what, slice - base));
      end
    end
    for (int slice = 0; slice < 4; slice++) begin
      if (loads[load].written[slice] && missed[slice-base]) begin
        check(first < 0 || loads[load].wb_start[slice] > first + latency_min / 2, $sformatf(
              "%s: missing member %0d written back after its fill", what, slice - base));
      end
      if (loads[load].written[slice] && warps[warp].precise) begin
        check(pass_at[warp][slice] > loads[load].wb_start[slice], $sformatf(
              "%s: pass of member %0d after its writeback", what, slice - base));
        for (int later = 0; later < 4; later++) begin
          if (loads[load].written[later] &&
              loads[load].wb_start[later] > loads[load].wb_start[slice] + 2) begin
            check(pass_at[warp][slice] < loads[load].wb_start[later], $sformatf(
                  "%s: member %0d passed before member %0d was written back", what,
                  slice - base, later - base));
          end
        end
      end
    end
  endtask

  // Shared range cases. A case gives the operand of one lane and the offset
  // of the instruction, and the other lanes take the words from low on with
  // the same offset, so their sums wrap whenever the offset does.
  typedef struct {
    logic [31:0] a;
    logic [31:0] imm;
  } range_case_t;

  function automatic void range_cases(logic [31:0] size, ref range_case_t cases[$]);
    logic [31:0] last;
    last = size - 4;
    cases.delete();

    // Edges at the allocation's end
    cases.push_back('{a: last, imm: 0});
    cases.push_back('{a: size, imm: 0});
    cases.push_back('{a: 0, imm: last});
    cases.push_back('{a: 4, imm: last});
    cases.push_back('{a: last, imm: 4});

    // Sums that wrap past 2^32
    cases.push_back('{a: 32'hffff_fffc, imm: size});
    cases.push_back('{a: 32'hffff_fffc, imm: size + 4});
    cases.push_back('{a: size, imm: 32'hffff_fffc});
    cases.push_back('{a: size + 4, imm: 32'hffff_fffc});
    cases.push_back('{a: 32'hffff_fff0, imm: 32'h0000_0020});
    cases.push_back('{a: 32'h0001_fff8, imm: 32'hfffe_0010});
    cases.push_back('{a: 32'hfffe_0010, imm: 32'h0002_0000});
    cases.push_back('{a: 32'h0001_0000, imm: 32'hffff_0008});
    cases.push_back('{a: 32'h8000_0000, imm: 32'h8000_0004});
    cases.push_back('{a: 32'h8000_0000, imm: 32'h8000_0000 + last});
    cases.push_back('{a: 32'h8000_0000, imm: 32'h8000_0000 + size});
    cases.push_back('{a: 32'h1234_5678, imm: 32'hedcb_a988});
    cases.push_back('{a: 32'h1234_5678, imm: 32'hedcb_a988 + last});
    cases.push_back('{a: 32'h1234_5678, imm: 32'hedcb_a988 + size});

    // Sums below zero, and upper bits left set
    cases.push_back('{a: 4, imm: 32'hffff_fff8});
    cases.push_back('{a: 0, imm: 32'hffff_fffc});
    cases.push_back('{a: 32'hffff_fffc, imm: 0});
    cases.push_back('{a: 32'h0001_fffc, imm: 4});
    cases.push_back('{a: 32'hfffe_0000, imm: 32'h0001_0000});
    cases.push_back('{a: 32'h0000_0010, imm: 32'h0100_0000});
    for (int bit_index = 12; bit_index < 32; bit_index++) begin
      cases.push_back('{a: (32'd1 << bit_index) | 32'h8, imm: 0});
      cases.push_back('{a: 32'h8, imm: 32'd1 << bit_index});
    end
  endfunction

  // Every case as a load and as a store, with all lanes active in even cases
  // and the case's lane alone in odd ones. A load of every word that a store
  // named inside the allocation follows it, so a store that faults is seen to
  // write nothing.
  task automatic range_sweep(int warp, logic [31:0] low);
    range_case_t cases[$];
    int lanes;
    int landed_inside;
    int landed_outside;
    lanes = group_lanes(warps[warp].group);
    range_cases(32'(cta_info[warps[warp].cta].smem_bytes), cases);
    landed_inside  = 0;
    landed_outside = 0;
    foreach (cases[index]) begin
      if (smem_inside(warps[warp].cta, cases[index].a + cases[index].imm)) landed_inside++;
      else landed_outside++;
      for (int store = 0; store < 2; store++) begin
        instr_tb_t instr;
        instr_tb_t readback;
        int lane;
        lane  = (index * 5 + store * 3) % lanes;
        instr = global_instr(warp, store ? OpSts : OpLds, 0, 32'h5a00_0000 + index * 256 + store * 64,
                             index % 2 ? 32'd1 << lane : 32'hffff_ffff >> (32 - lanes));
        instr.imm = cases[index].imm;
        for (int other = 0; other < 32; other++) instr.a[other] = low + 4 * other - instr.imm;
        instr.a[lane] = cases[index].a;
        send(warp, instr);
        if (!store) continue;

        readback = global_instr(warp, OpLds, 0, 0, '0);
        for (int other = 0; other < lanes; other++) begin
          readback.a[other] = instr.a[other] + instr.imm;
          readback.mask[other] = instr.mask[other] &&
              smem_inside(warps[warp].cta, readback.a[other]);
        end
        if (readback.mask != 0) send(warp, readback);
      end
    end
    drain(5000);
    $display("shared range, warp %0d in %0d bytes: %0d cases inside, %0d outside", warp,
             cta_info[warps[warp].cta].smem_bytes, landed_inside, landed_outside);
  endtask

  // Coalescer waiting entry cases. A gang of four sends a load or store with
  // every lane in a line of its own (32 pieces), and the instructions behind
  // it arrive in the next cycles, so they meet it while it is held.
  function automatic instr_tb_t line_per_lane(int warp, op_e op, logic [31:0] base,
                                              logic [31:0] value);
    instr_tb_t instr;
    instr = global_instr(warp, op, 0, value, '1);
    for (int lane = 0; lane < 32; lane++) instr.a[lane] = base + 128 * lane + 4 * lane;
    return instr;
  endfunction

  // Lanes 0 to 7 of the group in line first, lanes 8 to 15 in the next one
  function automatic instr_tb_t two_lines(int warp, op_e op, logic [31:0] first, logic [31:0] value,
                                          logic [31:0] mask);
    instr_tb_t instr;
    instr = global_instr(warp, op, 0, value, mask);
    for (int lane = 0; lane < 16; lane++) instr.a[lane] = first + 128 * (lane / 8) + 4 * lane;
    return instr;
  endfunction

  // Behind the held instruction come one with no active lane (a split-check
  // load of a pair, or a lone warp's store), one of two pieces that fills the
  // waiting entry and one of a single piece that finds the input's ready low.
  // The no-lane instruction must be dropped in its arrival cycle with no
  // piece, and every other instruction must give one piece per line.
  task automatic coalesce_no_lane_case(bit store);
    op_e          op;
    logic  [31:0] base;
    int           first_load;
    int           arrivals;
    int           behind;
    int           waits;
    int           pieces;
    int           lasts;
    int           moves;
    int           waiting;
    int           offers;
    int           lines_before;
    int           lines_sent;
    int           ready_errors;
    int           move_errors;
    int           pair;
    int           last;
    real          rate;
    string        kind;
    op = store ? OpStg : OpLdg;
    if (store) kind = "store";
    else kind = "load";
    base = FreshBase + 32'h6_0000 + (store ? 32'h2000 : 32'h0);
    arrivals = coalesce_no_lane_arrivals;
    behind = coalesce_no_lane_behind_held;
    waits = coalesce_no_lane_waits;
    pieces = coalesce_pieces;
    lasts = coalesce_last_pieces;
    moves = coalesce_move_ups;
    waiting = coalesce_waiting_cycles;
    offers = coalesce_ready_low_offers;
    ready_errors = coalesce_ready_errors;
    move_errors = coalesce_move_errors;
    lines_before = store ? aw_count : data_read_count;
    first_load = load_count;

    stream_warps.push_back(store ? 1 : 0);
    stream_instrs.push_back(line_per_lane(store ? 1 : 0, op, base, 32'h4e00_0000));
    if (store) begin
      stream_warps.push_back(13);
      stream_instrs.push_back(global_instr(13, OpStg, base + 32 * 128, 32'h4e10_0000, '0));
    end else begin
      instr_tb_t instr;
      instr = global_instr(4, OpLdg, base + 32 * 128, 0, '0);
      instr.lsplit = 1;
      stream_warps.push_back(4);
      stream_instrs.push_back(instr);
    end
    pair = store ? 6 : 5;
    stream_warps.push_back(pair);
    stream_instrs.push_back(two_lines(pair, op, base + 33 * 128, 32'h4e20_0000, 32'hffff));
    last = store ? 14 : 12;
    stream_warps.push_back(last);
    stream_instrs.push_back(global_instr(last, op, base + 35 * 128, 32'h4e30_0000, 32'hff));
    lines_sent = 32 + 2 + 1;

    // A pair's no-lane load is decided at allocation and does not split
    next_split = 0;
    stream(rate);
    next_split = -1;
    drain(5000);

    check(coalesce_no_lane_arrivals - arrivals == 1 && coalesce_no_lane_behind_held - behind == 1,
          $sformatf(
          "no-lane %s reached the coalescer while the held one had pieces left (%0d, %0d)",
          kind,
          coalesce_no_lane_arrivals - arrivals,
          coalesce_no_lane_behind_held - behind
          ));
    check(coalesce_no_lane_waits == waits, "no-lane instruction taken in its arrival cycle");
    check(coalesce_ready_errors == ready_errors && coalesce_move_errors == move_errors,
          "ready and move-ups of the waiting entry");
    check(coalesce_pieces - pieces == lines_sent && coalesce_last_pieces - lasts == 3, $sformatf(
          "%0d pieces and %0d last pieces for %0d lines of three instructions with lanes",
          coalesce_pieces - pieces,
          coalesce_last_pieces - lasts,
          lines_sent
          ));
    if (store) begin
      check(aw_count - lines_before == lines_sent, $sformatf(
            "%0d line writes for %0d lines stored", aw_count - lines_before, lines_sent));
    end else begin
      check(data_read_count - lines_before == lines_sent, $sformatf(
            "%0d line reads for %0d fresh lines loaded", data_read_count - lines_before, lines_sent
            ));
      check(
          loads[first_load+1].decided >= 0 && !loads[first_load+1].split &&
            loads[first_load+1].written == warps[4].group,
          "no-lane split-check load decided without a split and written back");
      check(
          loads[first_load].written == warps[0].group &&
            loads[first_load+2].written == warps[pair].group &&
            loads[first_load+3].written == warps[last].group,
          "loads with lanes written back");
    end
    $display(
        "coalescer, no-lane %s behind a held one: waiting entry filled %0d cycles, %0d move-ups, %0d cycles offered against a low ready",
        kind, coalesce_waiting_cycles - waiting, coalesce_move_ups - moves,
        coalesce_ready_low_offers - offers);
    check(
        coalesce_waiting_cycles > waiting && coalesce_move_ups > moves &&
          coalesce_ready_low_offers > offers,
        "waiting entry filled, moved up and held the input");
  endtask

  // A lone warp of CTA 3 sends a load or store of two fresh lines behind the
  // held instruction of CTA 0, and CTA 3 is killed while it waits. The CTA
  // stays busy while its instruction waits, and nothing of it reaches a
  // register or the L2.
  task automatic coalesce_kill_case(bit store);
    op_e              op;
    logic      [31:0] base;
    logic      [31:0] killed_line;
    instr_tb_t        killed;
    int               kills;
    int               lines_before;
    int               waited;
    int               busy_after_kill;
    int               move_errors;
    bit               sent;
    string            kind;
    op = store ? OpStg : OpLdg;
    if (store) kind = "store";
    else kind = "load";
    base = FreshBase + 32'h6_4000 + (store ? 32'h2000 : 32'h0);
    killed_line = base + 32 * 128;
    kills = coalesce_kills_while_waiting;
    move_errors = coalesce_move_errors;
    lines_before = store ? aw_count : data_read_count;

    // The kill drops the memory model's words of CTA 3, so they are compared
    // with the L2 before it
    foreach (model_global[addr]) begin
      if (cta_of_addr(addr) == 3) begin
        check(l2_read(addr) == model_global[addr], $sformatf("memory at %h before the kill", addr));
      end
    end

    stream_warps.push_back(store ? 3 : 2);
    stream_instrs.push_back(line_per_lane(store ? 3 : 2, op, base, 32'h4f00_0000));
    killed = global_instr(28, op, 0, 32'h4f10_0000, 32'hff);
    for (int lane = 0; lane < 8; lane++) killed.a[lane] = killed_line + 128 * (lane / 4) + 4 * lane;
    stream_warps.push_back(28);
    stream_instrs.push_back(killed);
    begin
      real rate;
      stream(rate);
    end
    waited = 0;
    while (!dut.u_coalesce.waiting_valid && waited < 40) begin
      @(posedge clk);
      #1;
      waited++;
    end
    check(waited < 40, "CTA 3's instruction waits behind the held one");
    kill_cta(3);

    // Busy while the killed instruction still waits
    busy_after_kill = 0;
    #1;
    while (dut.u_coalesce.waiting_valid) begin
      check(cta_busy[3] && !idle, "killed CTA busy while its instruction waits");
      busy_after_kill++;
      @(posedge clk);
      #1;
    end
    drain(5000);
    if (store) begin
      for (int lane = 0; lane < 8; lane++) model_global.delete(killed.a[lane]);
    end

    $display("coalescer, %s of a killed CTA: waited %0d cycles after the kill", kind,
             busy_after_kill);
    check(coalesce_kills_while_waiting - kills == 1,
          "kill took effect while the instruction waited");
    check(busy_after_kill > 0, "killed instruction still waited after the kill");
    check(coalesce_move_errors == move_errors, "killed instruction moved up with the last piece");
    check(cta_busy[3] == 1'b0, "killed CTA drained after its waiting instruction");
    if (store) begin
      sent = aw_per_line.exists(killed_line) || aw_per_line.exists(killed_line + 128);
      check(!sent && aw_count - lines_before == 32, $sformatf(
            "no write of the killed store, %0d line writes for the held store's 32",
            aw_count - lines_before
            ));
      for (int lane = 0; lane < 8; lane++) begin
        check(l2_read(killed.a[lane]) == initial_word(killed.a[lane]), $sformatf(
              "L2 word of lane %0d of the killed store unchanged", lane));
      end
    end else begin
      sent = ar_per_line.exists(killed_line) || ar_per_line.exists(killed_line + 128);
      check(!sent && data_read_count - lines_before == 32, $sformatf(
            "no read of the killed load, %0d line reads for the held load's 32",
            data_read_count - lines_before
            ));
    end
    revive_cta(3);
  endtask

  // Test sequence
  initial begin
    instr_tb_t instr;
    int warp;
    ord = '0;
    kill = '0;
    smem_clear = '0;
    inv_req = 1'b0;
    fill_req = '0;
    wb_ready = '1;
    axi_rsp = '0;
    for (int cta = 0; cta < MaxCtas; cta++) begin
      cta_info[cta] = '0;
      if (cta < 4) begin
        cta_info[cta].valid = 1'b1;
        cta_info[cta].cta_id = cta;
        cta_info[cta].smem_base = 7'(cta * 8);
        cta_info[cta].smem_bytes = 17'd8192;
        cta_info[cta].policy.precise = cta == 0 || cta == 3;
      end
    end
    read_known_failing();
    #1 rst_ni = 1'b0;
    wait_cycles(5);
    rst_ni = 1'b1;
    wait_cycles(2);

    // Shared memory starts from zero after a clear of every CTA's granules
    clear_smem(0, 32);
    check(1, "shared memory clear done");

    // Store, load, store, load of one word by one thread under write backpressure
    w_ready_pct = 10;
    aw_ready_pct = 20;
    warp = 20;
    send(warp, global_instr(warp, OpStg, global_region(warp), 32'h1111_0000, 32'h1));
    send(warp, global_instr(warp, OpLdg, global_region(warp), 0, 32'h1));
    send(warp, global_instr(warp, OpStg, global_region(warp), 32'h2222_0000, 32'h1));
    send(warp, global_instr(warp, OpLdg, global_region(warp), 0, 32'h1));
    drain(5000);

    // A load held behind an older store while a younger store of the line enters
    warp = 21;
    send(warp, global_instr(warp, OpLdg, global_region(warp), 0, 32'hff));
    drain(5000);
    send(warp, global_instr(warp, OpStg, global_region(warp), 32'h3333_0000, 32'h0f));
    send(warp, global_instr(warp, OpLdg, global_region(warp), 0, 32'hff));
    send(warp, global_instr(warp, OpStg, global_region(warp) + 8, 32'h4444_0000, 32'h3c));
    send(warp, global_instr(warp, OpLdg, global_region(warp), 0, 32'hff));
    drain(5000);
    w_ready_pct = 70;
    aw_ready_pct = 70;

    // Shared store with bank conflicts, then the barrier
    warp = 0;
    instr = global_instr(warp, OpSts, 0, 32'h5555_0000, '1);
    for (int lane = 0; lane < 32; lane++) instr.a[lane] = 128 * lane;
    send(warp, instr);
    bar_earliest.push_back(cycle + 32);
    instr.op = OpBar;
    send(warp, instr);
    warp  = 1;
    instr = global_instr(warp, OpLds, 0, 0, '1);
    for (int lane = 0; lane < 32; lane++) instr.a[lane] = 128 * (31 - lane);
    send(warp, instr);
    drain(2000);

    // Broadcast and conflicts on shared loads
    warp  = 2;
    instr = global_instr(warp, OpLds, smem_region(0), 0, '1);
    for (int lane = 0; lane < 32; lane++) instr.a[lane] = smem_region(0);
    send(warp, instr);
    instr = global_instr(warp, OpLds, smem_region(0), 0, '1);
    for (int lane = 0; lane < 32; lane++) instr.a[lane] = smem_region(0) + 128 * (lane % 8);
    send(warp, instr);
    drain(2000);

    // AXI error on one piece of a coalesced load
    warp = 3;
    read_poison[global_region(warp)+256] = 1;
    instr = global_instr(warp, OpLdg, 0, 0, '1);
    for (int lane = 0; lane < 32; lane++)
    instr.a[lane] = global_region(warp) + 128 * (lane / 8) + 4 * (lane % 8);
    send(warp, instr);
    expected_wb.delete(wb_key(0, warps[warp].slot, instr.rd));
    expected_wb.delete(wb_key(1, warps[warp].slot, instr.rd));
    expected_wb.delete(wb_key(2, warps[warp].slot, instr.rd));
    expected_wb.delete(wb_key(3, warps[warp].slot, instr.rd));
    expected_faults.push_back('{cls: ErrAxiRead, addr: global_region(warp) + 256, lane: 16,
                              warp: warp, group: '0, rec_warp: -1});
    warps[warp].faulted = 1;
    drain(5000);
    read_poison.delete(global_region(warp) + 256);

    // AXI error on a store
    warp = 4;
    write_poison[global_region(warp)+384] = 1;
    instr = global_instr(warp, OpStg, global_region(warp) + 384 + 8, 32'h6666_0000, 32'h1);
    send(warp, instr);
    model_global.delete(global_region(warp) + 384 + 8);
    expected_faults.push_back('{cls: ErrAxiWrite, addr: global_region(warp) + 384 + 8, lane: 0,
                              warp: warp, group: '0, rec_warp: -1});
    warps[warp].faulted = 1;
    drain(5000);
    write_poison.delete(global_region(warp) + 384);

    // Sixty-four reads in flight: every non-precise warp loads fresh lines
    latency_min = 400;
    latency_max = 600;
    for (int round = 0; round < 3; round++) begin
      for (int warp_index = 4; warp_index < 28; warp_index++) begin
        instr = global_instr(warp_index, OpLdg, 0, 0, 32'hff);
        for (int lane = 0; lane < 32; lane++) begin
          instr.a[lane] = global_region(warp_index) + 2048 + round * 512 + (lane % 4) * 128;
        end
        send(warp_index, instr);
      end
    end
    drain(20000);
    check(max_data_reads == 64, $sformatf("data reads in flight reached %0d", max_data_reads));
    latency_min   = 10;
    latency_max   = 120;

    // Throughput of the LSU input with a fast L2 and no backpressure: streams
    // of shuffles, L1 hits and single-line stores from the lone warps of CTA 2
    latency_min  = 10;
    latency_max  = 20;
    ar_ready_pct = 100;
    aw_ready_pct = 100;
    w_ready_pct  = 100;
    r_pct        = 100;
    b_pct        = 100;
    wb_ready_pct = 100;
    for (int warp_index = 12; warp_index < 28; warp_index++) begin
      send(warp_index, global_instr(warp_index, OpLdg, hit_line(warp_index), 0, 32'hff));
    end
    drain(5000);
    for (int kind = 0; kind < 3; kind++) begin
      real rate;
      int  reads_before;
      for (int count = 0; count < 192; count++) begin
        int warp_index;
        warp_index = 12 + count % 16;
        stream_warps.push_back(warp_index);
        if (kind == 0) begin
          stream_instrs.push_back(shuffle_instr(warp_index));
        end else if (kind == 1) begin
          stream_instrs.push_back(global_instr(warp_index, OpLdg, hit_line(warp_index), 0,
                                               32'hff));
        end else begin
          stream_instrs.push_back(global_instr(warp_index, OpStg, global_region(warp_index) + 3840,
                                               32'h1357_0000 + count * 16, 32'hff));
        end
      end
      reads_before = data_read_count;
      stream(rate);
      drain(5000);
      if (kind == 1) check(data_read_count == reads_before, "every load of the hit stream hit");
      $display("input throughput, %s: %0.3f groups per cycle",
               kind == 0 ? "shuffles" : kind == 1 ? "L1 hits" : "stores", rate);
      // Shuffles and L1 hits must keep up with one group per cycle, while a
      // store's four W beats take four cycles
      check(rate >= (kind == 0 ? 0.95 : kind == 1 ? 0.9 : 0.27), $sformatf(
            "input throughput %0.3f", rate));
    end

    // Store bandwidth: four 32-lane stores with every lane in a line of its
    // own give 128 writes of one word each
    w_beat_count   = 0;
    first_aw_cycle = -1;
    for (int warp_index = 0; warp_index < 4; warp_index++) begin
      instr = global_instr(warp_index, OpStg, 0, 32'h2468_0000 + warp_index * 64, '1);
      for (int lane = 0; lane < 32; lane++) begin
        instr.a[lane] = global_region(warp_index) + 128 * lane + 4 * (lane % 8);
      end
      stream_warps.push_back(warp_index);
      stream_instrs.push_back(instr);
    end
    begin
      real rate;
      stream(rate);
    end
    drain(5000);
    check(w_beat_count == 512, $sformatf("store beats %0d of 512", w_beat_count));
    $display("store bandwidth: %0d W beats in %0d cycles, %0.3f beats per cycle", w_beat_count,
             last_w_cycle - first_aw_cycle + 1,
             real'(w_beat_count) / real'(last_w_cycle - first_aw_cycle + 1));
    check(real'(w_beat_count) / real'(last_w_cycle - first_aw_cycle + 1) > 0.95,
          "W channel busy in nearly every cycle of a store burst");

    // Write limit: with every write response held, exactly 32 writes go out
    b_pct = 0;
    max_writes_outstanding = 0;
    for (int warp_index = 0; warp_index < 2; warp_index++) begin
      instr = global_instr(warp_index, OpStg, 0, 32'h3579_0000 + warp_index * 64, '1);
      for (int lane = 0; lane < 32; lane++) begin
        instr.a[lane] = global_region(warp_index) + 128 * lane + 4 * (lane % 8) + 8;
      end
      stream_warps.push_back(warp_index);
      stream_instrs.push_back(instr);
    end
    begin
      real rate;
      stream(rate);
    end
    wait_cycles(400);
    check(writes_outstanding == 32 && max_writes_outstanding == 32, $sformatf(
          "writes outstanding with responses held: %0d, at most %0d", writes_outstanding,
          max_writes_outstanding));
    b_pct = 100;
    drain(5000);
    ar_ready_pct = 70;
    aw_ready_pct = 70;
    w_ready_pct  = 70;
    r_pct        = 80;
    b_pct        = 70;
    wb_ready_pct = 80;
    latency_min  = 10;
    latency_max  = 120;

    // Random traffic
    fills_allowed = 1;
    for (int count = 0; count < RandomInstrs; count++) begin
      int choice;
      int tries;
      tries = 0;
      do begin
        choice = $urandom_range(Warps - 1);
        tries++;
        if (tries > 200) begin
          @(posedge clk);
          tries = 0;
        end
      end while (!warp_ready(
          choice
      ));
      send(choice, random_instr(choice, 1));
    end
    fills_allowed = 0;
    drain(50000);

    // Invalidate: a line changed behind the cache is seen only after inv_req
    warp = 30;
    send(warp, global_instr(warp, OpLdg, global_region(warp) + 1024, 0, 32'hff));
    drain(5000);
    l2_mem[global_region(warp)+1024] = 32'h7777_0001;
    model_global[global_region(warp)+1024] = 32'h7777_0001;
    inv_req <= 1'b1;
    @(posedge clk);
    inv_req <= 1'b0;
    wait_cycles(3);
    check(inv_done_count == 1, "one invalidate done");
    send(warp, global_instr(warp, OpLdg, global_region(warp) + 1024, 0, 32'hff));
    drain(5000);

    // L1 data parity: the line is dropped and the load refetches it
    send(warp, global_instr(warp, OpLdg, global_region(warp) + 1024, 0, 32'hff));
    drain(5000);
    flip_l1((global_region(warp) + 1024) >> 7 & 63, 0, 3);
    expected_errors.push_back(ErrL1Parity);
    expected_parity.push_back(parity_record(warp, 32'h100 + warp * 8, 0, 7'd1,
                                            global_region(warp) + 1024));
    send(warp, global_instr(warp, OpLdg, global_region(warp) + 1024, 0, 32'hff));
    drain(5000);
    check(expected_errors.size() == 0, "parity error reported");

    // Data and tag parity on a gang of two in slices 2 and 3. Lanes 0 to 9
    // (0 to 12 for the tag) load the next line, so the lowest lane in the
    // failing line is 10 (13), lane 2 (5) of the upper member. The data flip
    // is in word 21, which no lane reads, and the failing load has a PC of
    // its own.
    warp = 5;
    for (int tag = 0; tag < 2; tag++) begin
      logic [31:0] line;
      int split;
      line = global_region(warp) + 1536 + 256 * tag;
      split = tag ? 13 : 10;
      instr = global_instr(warp, OpLdg, line, 0, 32'hffff);
      for (int lane = 0; lane < split; lane++) instr.a[lane] = line + 128 + 4 * lane;
      send(warp, instr);
      drain(5000);
      if (tag) flip_l1_tags(line >> 7 & 63);
      else flip_l1(line >> 7 & 63, 2, 32 * 5 + 3);
      expected_errors.push_back(ErrL1Parity);
      expected_parity.push_back(parity_record(warp, 32'h100 + warp * 8 + 32'h40 * (tag + 1),
                                              split, tag ? 7'd0 : 7'd22, line));
      instr.rd = free_rd(warp);
      pc_offset = 32'h40 * (tag + 1);
      send(warp, instr);
      pc_offset = '0;
      drain(5000);
      check(expected_errors.size() == 0 && expected_parity.size() == 0, $sformatf(
            "%s parity error reported", tag ? "tag" : "data"));
    end

    // The flips went into every way of their sets, so we drop every line
    // before another way is hit
    inv_req <= 1'b1;
    @(posedge clk);
    inv_req <= 1'b0;
    wait_cycles(3);
    check(inv_done_count == 2, "second invalidate done");

    // Shared memory: a single-bit error is corrected and scrubbed
    warp = 29;
    instr = global_instr(warp, OpSts, 0, 32'h0bad_0000, 32'h1);
    instr.a[0] = smem_region(warp) + 4 * 7;
    send(warp, instr);
    drain(2000);
    shared_word = (cta_info[warps[warp].cta].smem_base * 1024 + smem_region(warp) + 4 * 7) / 4;
    flip_smem(shared_word, 4);
    expected_errors.push_back(ErrSmemCorrected);
    instr.op = OpLds;
    instr.rd = free_rd(warp);
    send(warp, instr);
    drain(2000);
    wait_cycles(10);
    check(smem_code(shared_word) == secded_encode(32'h0bad_0000),
          "scrub rewrote the corrected word");

    // A double-bit error writes nothing and raises the interrupt
    flip_smem(shared_word, 2);
    flip_smem(shared_word, 9);
    expected_errors.push_back(ErrSmemUncorrected);
    instr.rd = free_rd(warp);
    send(warp, instr);
    expected_wb.delete(wb_key(base_slice(warps[warp].group), warps[warp].slot, instr.rd));
    drain(2000);
    check(expected_errors.size() == 0, "shared-memory errors reported");
    check(kill_req_count[warps[warp].cta] == 1, "kill requested for the uncorrectable shared load");
    check(smem_code(shared_word) != secded_encode(32'h0bad_0000),
          "no scrub of an uncorrectable word");

    // Load return buffer: lane 0 of a load hits and waits in its buffer row
    // while lanes 4 to 7 miss. A single-bit flip there is corrected and
    // recorded, a double-bit flip drops the result, records the error with
    // the interrupt and asks for a kill of the CTA.
    warp = 28;
    send(warp, global_instr(warp, OpLdg, global_region(warp) + 2048, 0, 32'hff));
    drain(5000);
    latency_min = 200;
    latency_max = 250;
    wb_ready_pct = 30;
    for (int flips = 1; flips <= 2; flips++) begin
      int slot;
      int kills_before;
      kills_before = kill_req_count[warps[warp].cta];
      instr = global_instr(warp, OpLdg, global_region(warp) + 2048, 0, 32'hff);
      for (int lane = 4; lane < 8; lane++) begin
        instr.a[lane] = global_region(warp) + 2048 + flips * 256 + 4 * lane;
      end
      send(warp, instr);
      do begin
        @(posedge clk);
        #1;
      end while (!(dut.delivery.valid && dut.delivery.lanes[0]));
      slot = int'(dut.delivery.islot);
      @(posedge clk);
      #1;
      dut.u_return.g_lane[0].u_buffer.mem[slot][5] = ~dut.u_return.g_lane[0].u_buffer.mem[slot][5];
      if (flips == 2) begin
        dut.u_return.g_lane[0].u_buffer.mem[slot][33] =
            ~dut.u_return.g_lane[0].u_buffer.mem[slot][33];
        expected_wb.delete(wb_key(base_slice(warps[warp].group), warps[warp].slot, instr.rd));
        expected_errors.push_back(ErrRetUncorrected);
      end else begin
        expected_errors.push_back(ErrRetCorrected);
      end
      while (dut.u_return.slot_valid[slot]) @(posedge clk);
      if (flips == 2) warps[warp].waiting = 0;
      drain(2000);
      check(expected_errors.size() == 0, $sformatf("load buffer error with %0d flips reported",
                                                   flips));
      check(kill_req_count[warps[warp].cta] == kills_before + flips - 1, $sformatf(
            "kill requests after %0d flips", flips));
    end
    wb_ready_pct = 80;
    latency_min = 10;
    latency_max = 120;

    // Line buffers. Lanes read words 8 to 15 of a fresh line while one flip,
    // then two, land in word 11 (codeword 3 of beat 1) once beat 1 is in.
    // One flip is corrected, two send the MSHR to read the line again under
    // its own ID, and in both cases the load gets the L2's data.
    latency_min = 10;
    latency_max = 20;
    r_pct = 100;
    warp = 12;
    for (int flips = 1; flips <= 2; flips++) begin
      logic [31:0] line;
      int id;
      int reads_before;
      line = FreshBase + 32'h4_0000 + flips * 128;
      send(warp, global_instr(warp, OpLdg, line + 32, 0, 32'hff));
      while (!ar_ids.exists(line)) @(posedge clk);
      id = int'(ar_ids[line][0]);
      do begin
        @(posedge clk);
        #1;
      end while (dut.u_l1.u_mshr.mshr_beats[id] != 2);
      dut.u_l1.u_fill.g_linebuf[1].u_linebuf.mem[id][3*39+5] =
          ~dut.u_l1.u_fill.g_linebuf[1].u_linebuf.mem[id][3*39+5];
      if (flips == 2) begin
        dut.u_l1.u_fill.g_linebuf[1].u_linebuf.mem[id][3*39+17] =
            ~dut.u_l1.u_fill.g_linebuf[1].u_linebuf.mem[id][3*39+17];
      end
      expected_records.push_back(spec_record(
          flips == 1 ? ErrLineCorrected : ErrLineUncorrected, -1, 0,
          flips == 1 ? secded_column(5) : secded_column(5) ^ secded_column(17), line + 4 * 11));
      drain(5000);
      check(expected_records.size() == 0, $sformatf("line buffer record with %0d flips", flips));
      check(ar_per_line[line] == flips && ar_ids[line].size() == flips &&
            ar_ids[line][flips-1] == id, $sformatf(
            "line read %0d times after %0d flips, IDs %p", ar_per_line[line], flips,
            ar_ids[line]));
      reads_before = data_read_count;
      send(warp, global_instr(warp, OpLdg, line, 0, 32'hff));
      drain(5000);
      check(data_read_count == reads_before, $sformatf(
            "line installed after %0d flips, read again as a hit", flips));
    end

    // Target rows. Lone warps of CTAs 2 and 3 load one line, so the MSHR
    // holds two targets. Flips in codeword 1 of the first target's row are
    // corrected (one), or kill that target's CTA while the other target is
    // served (two), or are ignored when the CTA is already dead.
    latency_min = 200;
    latency_max = 200;
    for (int flips = 1; flips <= 3; flips++) begin
      logic [31:0] line;
      int id;
      int kills_before;
      instr_tb_t first;
      line = FreshBase + 32'h4_1000 + flips * 128;
      kills_before = kill_req_count[2];
      kill_records.delete();
      first = global_instr(14, OpLdg, line, 0, 32'hff);
      send(14, first);
      send(41, global_instr(41, OpLdg, line + 32, 0, 32'hff));
      while (!ar_ids.exists(line)) @(posedge clk);
      id = int'(ar_ids[line][0]);
      wait_cycles(20);
      check(dut.u_l1.u_mshr.mshr_targets[id] == 2, "second load merged into the line's MSHR");
      if (flips == 3) kill_cta(2);
      dut.u_l1.u_mshr.u_targets.mem[id*4][39+7] = ~dut.u_l1.u_mshr.u_targets.mem[id*4][39+7];
      if (flips >= 2) begin
        dut.u_l1.u_mshr.u_targets.mem[id*4][39+30] = ~dut.u_l1.u_mshr.u_targets.mem[id*4][39+30];
      end
      if (flips == 1) begin
        expected_records.push_back(spec_record(ErrTargetCorrected, -1, 2, secded_column(7),
                                               256 + id * 4));
      end else if (flips == 2) begin
        expected_records.push_back(spec_record(ErrTargetUncorrected, -1, 2,
                                               secded_column(7) ^ secded_column(30), 256 + id * 4));
        expected_wb.delete(wb_key(base_slice(warps[14].group), warps[14].slot, first.rd));
      end
      while (reads.size() != 0) @(posedge clk);
      wait_cycles(40);
      warps[14].waiting = 0;
      drain(5000);
      check(expected_records.size() == 0, $sformatf("target row record with %0d flips", flips));
      check(kill_req_count[2] == kills_before + (flips == 2), $sformatf(
            "kill requests of CTA 2 after %0d target flips", flips));
      if (flips == 2) begin
        check(kill_records.size() == 1 && kill_records[0] == spec_record(
              ErrTargetUncorrected, -1, 2, secded_column(7) ^ secded_column(30), 256 + id * 4),
              "target kill record toward the CTA");
      end
      if (flips == 3) revive_cta(2);
    end
    latency_min = 10;
    latency_max = 120;

    // Write data. With AWREADY low the first store sits in the AXI master and
    // the second on the request port, so the third stays unread in its entry
    // while one flip (strobe of byte 3) or two (codeword 1) land in it. One is
    // corrected, two drop the piece before AW and kill the store's CTA.
    for (int flips = 1; flips <= 2; flips++) begin
      logic [31:0] line;
      int entry;
      int kills_before;
      err_evt_t expected;
      warp = 13;
      line = FreshBase + 32'h4_2000 + flips * 512;
      kills_before = kill_req_count[2];
      kill_records.delete();
      aw_ready_pct = 0;
      for (int piece = 0; piece < 3; piece++) begin
        send(warp, global_instr(warp, OpStg, line + piece * 128, 32'h5a00_0000 + flips * 256 +
                                piece * 16, 32'hff));
      end
      wait_cycles(10);
      entry = (int'(dut.u_l1.u_write.write_alloc_ptr) + 63) % 64;
      check(dut.u_l1.u_write.write_line[entry] == (line + 256) >> 7 &&
            !dut.u_l1.u_write.write_issued[entry], "third store unread in its entry");
      if (flips == 1) begin
        dut.u_l1.u_write.u_write_data.mem[entry][32*39+3] =
            ~dut.u_l1.u_write.u_write_data.mem[entry][32*39+3];
        expected_records.push_back(spec_record(ErrWdataCorrected, warp, 2, secded_column(3),
                                               32 * 64 + entry));
      end else begin
        dut.u_l1.u_write.u_write_data.mem[entry][39+0] =
            ~dut.u_l1.u_write.u_write_data.mem[entry][39+0];
        dut.u_l1.u_write.u_write_data.mem[entry][39+31] =
            ~dut.u_l1.u_write.u_write_data.mem[entry][39+31];
        expected = spec_record(ErrWdataUncorrected, warp, 2, secded_column(0) ^ secded_column(31),
                               64 + entry);
        expected_records.push_back(expected);
        for (int lane = 0; lane < 8; lane++) model_global.delete(line + 256 + 4 * lane);
      end
      aw_ready_pct = 70;
      drain(5000);
      check(expected_records.size() == 0, $sformatf("write data record with %0d flips", flips));
      check(aw_per_line.exists(line + 128) && !aw_per_line.exists(line + 256) == (flips == 2),
            $sformatf("AW of the checked piece after %0d flips", flips));
      check(kill_req_count[2] == kills_before + flips - 1, $sformatf(
            "kill requests of CTA 2 after %0d write data flips", flips));
      for (int lane = 0; lane < 8; lane++) begin
        check(l2_read(line + 256 + 4 * lane) == model_global_read(line + 256 + 4 * lane),
              $sformatf("L2 word %0d of the checked piece after %0d flips", lane, flips));
      end
      if (flips == 2) begin
        check(kill_records.size() == 1 && kill_records[0] == expected,
              "write data kill record toward the CTA");
      end
    end

    // Instructions already inside drain with no new ones sent
    latency_min = 100;
    latency_max = 200;
    for (int warp_index = 4; warp_index < 12; warp_index++) begin
      send(warp_index, global_instr(warp_index, OpLdg, global_region(warp_index) + 3072, 0, 32'hff
           ));
      send(warp_index, global_instr(
           warp_index, OpStg, global_region(warp_index) + 3584, 32'h8888_0000, 32'hff));
    end
    wait_cycles(800);
    check(reads.size() == 0 && b_queue.size() == 0,
          "every burst finishes with no new instructions");
    check(idle, "idle once the instructions inside have drained");
    drain(5000);

    // Kill drops stores not yet on AXI and every later writeback of the CTA
    aw_ready_pct = 0;
    for (int warp_index = 12; warp_index < 28; warp_index++) begin
      send(warp_index, global_instr(
           warp_index, OpStg, global_region(warp_index) + 1536, 32'h9999_0000, 32'hff));
      send(warp_index, global_instr(warp_index, OpLdg, global_region(warp_index) + 2560, 0, 32'hff
           ));
    end
    kill_cta(2);
    wait_cycles(50);
    aw_ready_pct = 70;
    drain(20000);
    check(writes_after_kill <= 1, $sformatf("%0d killed stores reached AXI", writes_after_kill));
    check(cta_busy[2] == 1'b0, "killed CTA drained");
    revive_cta(2);

    // Kill with loads of the CTA in MSHRs. The reads already sent complete and
    // are answered once, no writeback of the CTA appears, and the CTA stays
    // busy until its last read has returned.
    latency_min = 300;
    latency_max = 400;
    ar_count = 0;
    r_last_count = 0;
    busy_samples = 0;
    for (int warp_index = 12; warp_index < 28; warp_index++) begin
      send(warp_index, global_instr(warp_index, OpLdg, global_region(warp_index) + 1152, 0, 32'hff
           ));
    end
    while (ar_count < 16) @(posedge clk);
    kill_cta(2);
    for (int warp_index = 12; warp_index < 28; warp_index++) begin
      send(warp_index, global_instr(warp_index, OpLdg, global_region(warp_index) + 1280, 0, 32'hff
           ));
    end
    forget_cta(2);
    drain(5000);
    check(ar_count == 16 && r_last_count == 16, $sformatf(
          "reads of the killed CTA: %0d sent, %0d answered, none after the kill", ar_count,
          r_last_count));
    check(busy_samples >= 300, "busy checked while the killed CTA's reads were out");
    check(cta_busy[2] == 1'b0, "killed CTA drained after its reads");
    revive_cta(2);

    // Kill with stores of the CTA held behind AW and W backpressure. Only a
    // write whose AWVALID was already up may still reach the L2.
    latency_min = 10;
    latency_max = 120;
    aw_ready_pct = 5;
    w_ready_pct = 5;
    late_killed_writes = 0;
    ar_count = 0;
    r_last_count = 0;
    aw_count = 0;
    b_count = 0;
    for (int warp_index = 12; warp_index < 28; warp_index++) begin
      instr = global_instr(warp_index, OpStg, 0, 32'h5a5a_0000, 32'hff);
      for (int lane = 0; lane < 8; lane++) begin
        instr.a[lane] = global_region(warp_index) + 1408 + 128 * lane;
      end
      send(warp_index, instr);
    end
    while (aw_count < 2) @(posedge clk);
    kill_cta(2);
    wait_cycles(20);
    aw_ready_pct = 70;
    w_ready_pct = 70;
    drain(20000);
    check(late_killed_writes == 0, $sformatf("%0d writes of the killed CTA sent after the kill",
                                            late_killed_writes));
    check(aw_count < 128, $sformatf("held writes dropped, %0d of 128 sent", aw_count));
    check(aw_count == b_count && ar_count == r_last_count, "every AXI request answered once");
    check(cta_busy[2] == 1'b0, "killed CTA drained after its writes");
    revive_cta(2);

    // Kill during the conflict passes of a shared store: the lanes not yet
    // written stay as they were, and no bank write of the CTA follows
    warp = 12;
    late_killed_smem = 0;
    instr = global_instr(warp, OpSts, 0, 32'h7e7e_0000, 32'hff);
    // Every lane is in bank 1, so the store takes eight passes
    for (int lane = 0; lane < 8; lane++) instr.a[lane] = smem_region(warp) + 4 + 128 * lane;
    for (int lane = 0; lane < 8; lane++) begin
      shared_before[lane] = model_shared_read(2, smem_region(warp) + 4 + 128 * lane);
    end
    send(warp, instr);
    do begin
      @(posedge clk);
      #1;
    end while (!(dut.u_smem.state == 2'd1 && dut.u_smem.instr.cta == 2));
    @(posedge clk);
    @(posedge clk);
    kill_cta(2);
    drain(2000);
    begin
      int written;
      written = 0;
      for (int lane = 0; lane < 8; lane++) begin
        int word;
        logic [31:0] stored;
        word = (int'(cta_info[2].smem_base) * 1024 + smem_region(warp) + 4 + 128 * lane) / 4;
        stored = dut.u_smem.g_bank[1].u_ram.mem[word/32][31:0];
        if (stored == 32'h7e7e_0000 + lane) written++;
        else check(stored == shared_before[lane], $sformatf(
                   "shared word of lane %0d kept its value", lane));
      end
      check(written > 0 && written < 8, $sformatf("kill landed between passes, %0d of 8 written",
                                                  written));
    end
    check(late_killed_smem == 0, $sformatf("%0d shared writes after the kill", late_killed_smem));
    check(cta_busy[2] == 1'b0, "killed CTA drained after its shared store");
    model_shared.delete(2);
    revive_cta(2);

    // Fill install against a store of the line. A load misses and its fill
    // is held, then the data is released so that the fill's first drain
    // cycle meets the store's decision. Each round moves the release by the
    // gap seen in the round before, and then one cycle either side. The
    // install in F2 must look at the MSHR mark as it stands in that cycle: if
    // it used the mark of the cycle before, a store deciding in the install
    // cycle would leave the old line valid, and the load after the store
    // would hit it and return the old word.
    latency_min = 0;
    latency_max = 0;
    same_cycle_marks = 0;
    begin
      int release_at;
      release_at = 10;
      for (int round = 0; round < 12; round++) begin
        logic [31:0] line;
        line = FreshBase + 128 * round;
        watch_line = line[31:7];
        watch_store = -1;
        watch_drain = -1;
        r_pct = 0;
        send(32, global_instr(32, OpLdg, line, 0, 32'hff));
        while (!ar_per_line.exists(line)) @(posedge clk);
        wait_cycles(4);
        fork
          begin
            wait_cycles(release_at);
            r_pct = 100;
          end
          begin
            wait_cycles(10);
            send(33, global_instr(33, OpStg, line, 32'hc0de_0000 + round * 256, 32'hff));
          end
        join
        r_pct = 100;
        drain(2000);
        send(34, global_instr(34, OpLdg, line, 0, 32'hff));
        drain(2000);
        release_at = release_at - int'(watch_drain - watch_store) + (round % 3 == 1 ? -1 :
            round % 3 == 2 ? 1 : 0);
        if (release_at < 0) release_at = 0;
        if (release_at > 40) release_at = 40;
      end
    end
    check(same_cycle_marks > 0, "a store met a fill install in the same cycle");
    r_pct = 80;
    latency_min = 10;
    latency_max = 120;

    // A second miss right behind the first. Two loads of one missing line
    // decide in consecutive cycles; the second must see the MSHR that the
    // first allocated a cycle before and merge. If it used the MSHR state
    // read with its tags, it would open a second MSHR and the line would be
    // read twice.
    ar_per_line.delete();
    back_to_back_merges = 0;
    for (int round = 0; round < 4; round++) begin
      for (int warp_index = 36; warp_index < 40; warp_index++) begin
        stream_warps.push_back(warp_index);
        stream_instrs.push_back(global_instr(warp_index, OpLdg, FreshBase + 4096 + 128 * round, 0,
                                             32'hff));
      end
      begin
        real rate;
        stream(rate);
      end
      drain(5000);
      check(ar_per_line[FreshBase+4096+128*round] == 1, $sformatf(
            "line read %0d times by four loads", ar_per_line[FreshBase+4096+128*round]));
    end
    check(back_to_back_merges > 0, "a miss merged in the cycle after its line's allocation");

    // Load split: decisions against the model of warm and cold lines, and
    // the order of member writebacks and passes. Fills take 100 to 150
    // cycles, so a missing member finishes well after the others.
    latency_min = 100;
    latency_max = 150;
    begin
      int     line_of[32];
      int     load;
      smask_t hit;
      smask_t missed;
      int     kills_before;

      // Gang of four, members 0 and 2 warm: split
      next_lsplit_case();
      warm_lines('{0, 2});
      for (int lane = 0; lane < 32; lane++) line_of[lane] = lane / 8;
      send_lsplit(0, line_of, '1, load, hit, missed);
      drain(5000);
      check(loads[load].split, "gang of four with two warm members splits");
      check_member_order(load, missed, "two of four warm");

      // Every member warm, then every member cold: no split
      next_lsplit_case();
      warm_lines('{0, 1, 2, 3});
      send_lsplit(1, line_of, '1, load, hit, missed);
      drain(5000);
      check(!loads[load].split, "all warm, no split");
      check_member_order(load, missed, "all warm");
      next_lsplit_case();
      send_lsplit(2, line_of, '1, load, hit, missed);
      drain(5000);
      check(!loads[load].split, "all cold, no split");
      check_member_order(load, missed, "all cold");

      // A piece spanning members 0 and 1 misses while their other lanes and
      // members 2 and 3 are warm. Members 0 and 1 both miss and finish on
      // the one fill.
      next_lsplit_case();
      warm_lines('{0, 2, 3, 4});
      for (int lane = 0; lane < 32; lane++) begin
        line_of[lane] = lane < 4 ? 0 : lane < 12 ? 1 : lane < 16 ? 2 : lane < 24 ? 3 : 4;
      end
      send_lsplit(3, line_of, '1, load, hit, missed);
      drain(5000);
      check(hit == 4'b1100 && missed == 4'b0011 && loads[load].split,
            "spanning piece: members 0 and 1 miss");
      check(loads[load].wb_start[0] == loads[load].wb_start[1],
            "members of one missing piece finish together");
      check_member_order(load, missed, "spanning piece missed");

      // The spanning piece hits and member 1's other lanes miss, in a gang
      // of two with precise mode off
      next_lsplit_case();
      warm_lines('{0, 1});
      for (int lane = 0; lane < 32; lane++) line_of[lane] = lane < 4 ? 0 : lane < 12 ? 1 : 2;
      send_lsplit(4, line_of, 32'hffff, load, hit, missed);
      drain(5000);
      check(hit == 4'b0001 && missed == 4'b0010 && loads[load].split,
            "spanning piece hit: only member 1 misses");
      check_member_order(load, missed, "spanning piece hit");

      // The second pair of slices
      next_lsplit_case();
      warm_lines('{1});
      for (int lane = 0; lane < 32; lane++) line_of[lane] = lane / 8;
      send_lsplit(5, line_of, 32'hffff, load, hit, missed);
      drain(5000);
      check(loads[load].split && loads[load].members == 4'b1100, "gang of two in slices 2 and 3");
      check_member_order(load, missed, "second pair");

      // A member with no lanes finishes with the ready members, and counts
      // neither as hit nor as missed
      next_lsplit_case();
      warm_lines('{0, 3});
      send_lsplit(0, line_of, 32'hff00_ffff, load, hit, missed);
      drain(5000);
      check(hit == 4'b1001 && missed == 4'b0010 && loads[load].split, "member with no lanes");
      check(loads[load].wb_start[2] == loads[load].wb_start[0], "empty member with the hits");
      check_member_order(load, missed, "member with no lanes");
      next_lsplit_case();
      warm_lines('{2});
      send_lsplit(1, line_of, 32'h00ff_0000, load, hit, missed);
      drain(5000);
      check(!loads[load].split, "one member with lanes does not split");

      // No lane at all: decided at once, no split
      send_lsplit(2, line_of, 32'h0, load, hit, missed);
      drain(5000);
      check(!loads[load].split && loads[load].written == 4'b1111, "empty split-check load");

      // A load that faults at address check gets no decision
      begin
        instr_tb_t instr;
        instr = gang_load(3, line_of, '1);
        instr.a[13] = instr.a[13] + 2;
        send(3, instr);
        drain(2000);
      end

      // AXI error on a missing member in precise mode. Only member 3 halts,
      // and the record names its own narrow warp and lane.
      next_lsplit_case();
      warm_lines('{0, 1, 2});
      read_poison[case_line(3)] = 1;
      send_lsplit(1, line_of, '1, load, hit, missed);
      forget_member(load, 3);
      expected_faults.push_back('{cls: ErrAxiRead, addr: case_line(3) + 4 * 24, lane: 0, warp: 1,
                                group: 4'b1000, rec_warp: warp_id(2'd3, warps[1].slot)});
      warps[1].faulted = 1;
      drain(5000);
      check(loads[load].split && loads[load].written == 4'b0111,
            "error on a missing member: the others are written back");
      check_member_order(load, missed, "error on a missing member");
      read_poison.delete(case_line(3));

      // Errors on two lines of two members. The record names the lowest
      // failed lane, whichever line returns first.
      next_lsplit_case();
      warm_lines('{0});
      read_poison[case_line(1)] = 1;
      read_poison[case_line(3)] = 1;
      send_lsplit(2, line_of, '1, load, hit, missed);
      forget_member(load, 1);
      forget_member(load, 3);
      expected_faults.push_back('{cls: ErrAxiRead, addr: case_line(1) + 4 * 8, lane: 0, warp: 2,
                                group: 4'b1010, rec_warp: warp_id(2'd1, warps[2].slot)});
      warps[2].faulted = 1;
      drain(5000);
      check(loads[load].written == 4'b0101, "errors on two members: the other two written back");
      read_poison.delete(case_line(1));
      read_poison.delete(case_line(3));

      // The same with line 3 failing first: a lone load of that line is
      // already in flight, and member 3's piece merges into its MSHR
      next_lsplit_case();
      warm_lines('{0});
      read_poison[case_line(1)] = 1;
      read_poison[case_line(3)] = 1;
      send(41, global_instr(41, OpLdg, case_line(3), 0, 32'hff));
      forget_member(last_load, 0);
      expected_faults.push_back('{cls: ErrAxiRead, addr: case_line(3), lane: 0, warp: 41,
                                group: '0, rec_warp: -1});
      warps[41].faulted = 1;
      wait_cycles(40);
      send_lsplit(2, line_of, '1, load, hit, missed);
      forget_member(load, 1);
      forget_member(load, 3);
      expected_faults.push_back('{cls: ErrAxiRead, addr: case_line(1) + 4 * 8, lane: 0, warp: 2,
                                group: 4'b1010, rec_warp: warp_id(2'd1, warps[2].slot)});
      warps[2].faulted = 1;
      begin
        int waited;
        waited = 0;
        while (warps[41].faulted && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        check(waited < 2000 && warps[2].faulted, "line 3 failed before line 1 returned");
      end
      drain(5000);
      check(loads[load].written == 4'b0101, "errors in the other order: two members written back");
      read_poison.delete(case_line(1));
      read_poison.delete(case_line(3));

      // A split-check load that does not split faults per member as well
      next_lsplit_case();
      read_poison[case_line(2)] = 1;
      send_lsplit(3, line_of, '1, load, hit, missed);
      forget_member(load, 2);
      expected_faults.push_back('{cls: ErrAxiRead, addr: case_line(2) + 4 * 16, lane: 0, warp: 3,
                                group: 4'b0100, rec_warp: warp_id(2'd2, warps[3].slot)});
      warps[3].faulted = 1;
      drain(5000);
      check(!loads[load].split && loads[load].written == 4'b1011,
            "no split: only the failed member halts");
      read_poison.delete(case_line(2));

      // With precise mode off the whole gang halts, with the leader's record
      next_lsplit_case();
      warm_lines('{0});
      read_poison[case_line(1)] = 1;
      send_lsplit(6, line_of, 32'hffff, load, hit, missed);
      forget_member(load, 1);
      expected_faults.push_back('{cls: ErrAxiRead, addr: case_line(1) + 4 * 8, lane: 8, warp: 6,
                                group: '0, rec_warp: warp_id(2'd0, warps[6].slot)});
      warps[6].faulted = 1;
      drain(5000);
      check(loads[load].split && loads[load].written == 4'b0001,
            "precise mode off: the hit member is written back");
      read_poison.delete(case_line(1));

      // A double-bit flip in member 0's return row while it waits with
      // member 2 for their common line. Only member 0's result is dropped,
      // and its pass is withheld.
      next_lsplit_case();
      warm_lines('{0, 2, 3});
      for (int lane = 0; lane < 32; lane++) begin
        line_of[lane] = lane < 4 ? 0 : lane < 8 ? 1 : lane < 16 ? 2 : lane < 24 ? 1 : 3;
      end
      kills_before = kill_req_count[0];
      send_lsplit(0, line_of, '1, load, hit, missed);
      do begin
        @(posedge clk);
        #1;
      end while (!(dut.delivery.valid && dut.delivery.lanes[0]));
      begin
        int slot;
        slot = int'(dut.delivery.islot);
        @(posedge clk);
        #1;
        dut.u_return.g_lane[0].u_buffer.mem[slot][3] = ~dut.u_return.g_lane[0].u_buffer.mem[slot][3];
        dut.u_return.g_lane[0].u_buffer.mem[slot][20] =
            ~dut.u_return.g_lane[0].u_buffer.mem[slot][20];
      end
      forget_member(load, 0);
      expected_errors.push_back(ErrRetUncorrected);
      begin
        int waited;
        waited = 0;
        while (loads[load].written != 4'b1110 && waited < 2000) begin
          @(posedge clk);
          waited++;
        end
        check(waited < 2000, "members 1 to 3 written back");
      end
      wait_cycles(10);
      check(warps[0].waiting == 4'b0001, "no pass for the dropped member");
      warps[0].waiting = 0;
      drain(5000);
      check(hit == 4'b1010 && missed == 4'b0101 && loads[load].split,
            "double-bit case decision");
      check(loads[load].wb_start[2] > loads[load].wb_start[1] + latency_min / 2,
            "member 2 written back on its fill");
      check(expected_errors.size() == 0, "uncorrectable return row reported");
      check(kill_req_count[0] == kills_before + 1, "kill requested for the dropped member");
    end
    latency_min = 10;
    latency_max = 120;

    // Kill while a split load's fills are in flight: the members that hit
    // have finished, and the missing ones are never written back
    latency_min = 300;
    latency_max = 400;
    begin
      int     line_of[32];
      int     load;
      smask_t hit;
      smask_t missed;
      int     waited;
      for (int lane = 0; lane < 32; lane++) line_of[lane] = lane / 8;
      next_lsplit_case();
      warm_lines('{0, 1});
      send_lsplit(3, line_of, '1, load, hit, missed);
      waited = 0;
      while (loads[load].written != 4'b0011 && waited < 200) begin
        @(posedge clk);
        waited++;
      end
      check(loads[load].split && waited < 200, "hit members finished before the kill");
      kill_cta(0);
      wait_cycles(50);
      check(reads.size() != 0 && cta_busy[0], "killed CTA busy while its fills are out");
      drain(5000);
      check(loads[load].written == 4'b0011, "missing members not written back after the kill");
      check(cta_busy[0] == 1'b0, "killed CTA drained after its fills");
      revive_cta(0);

      // Kills around the decision. The next split-check load of the gang is
      // decided on its own pieces alone.
      latency_min = 10;
      latency_max = 120;
      for (int delay = 0; delay < 12; delay += 2) begin
        next_lsplit_case();
        warm_lines('{0});
        send_lsplit(1, line_of, '1, load, hit, missed);
        wait_cycles(delay);
        kill_cta(0);
        drain(5000);
        check(cta_busy[0] == 1'b0, $sformatf("killed CTA drained, kill %0d cycles after", delay));
        revive_cta(0);
        next_lsplit_case();
        warm_lines('{0, 1, 2});
        send_lsplit(1, line_of, '1, load, hit, missed);
        drain(5000);
        check(loads[load].split && hit == 4'b0111, $sformatf(
              "decision of the load after a kill %0d cycles after the last", delay));
      end
    end

    // A piece that stalls counts as a miss at its first lookup, so the
    // decision leaves at once with every MSHR taken and with the line's MSHR
    // full of targets
    latency_min = 10;
    latency_max = 20;
    for (int variant = 0; variant < 2; variant++) begin
      int     line_of[32];
      int     load;
      smask_t hit;
      smask_t missed;
      longint sent;
      next_lsplit_case();
      warm_lines('{0});
      r_pct = 0;
      for (int index = 0; index < (variant == 0 ? 8 : 4); index++) begin
        instr_tb_t instr;
        instr = global_instr(12 + index, OpLdg, 0, 0, 32'hff);
        for (int lane = 0; lane < 8; lane++) begin
          instr.a[lane] = variant == 0 ? FreshBase + 32'h2_0000 + (index * 8 + lane) * 128 + 4 * lane :
              case_line(1) + 4 * lane;
        end
        send(12 + index, instr);
      end
      begin
        int targets;
        int waited;
        waited = 0;
        do begin
          @(posedge clk);
          waited++;
          targets = 0;
          for (int mshr = 0; mshr < 64; mshr++) targets += int'(dut.u_l1.u_mshr.mshr_targets[mshr]);
        end while (!(variant == 0 ? dut.u_l1.mshr_valid == '1 : targets == 4) && waited < 200);
        check(waited < 200, "MSHRs taken before the split-check load");
      end
      for (int lane = 0; lane < 32; lane++) line_of[lane] = lane / 8;
      send_lsplit(7, line_of, 32'hffff, load, hit, missed);
      sent = cycle;
      while (loads[load].decided < 0 && cycle < sent + 40) @(posedge clk);
      check(loads[load].decided >= 0 && loads[load].decided - sent <= 12, $sformatf(
            "decision %0d cycles after a load whose piece stalls", loads[load].decided - sent));
      wait_cycles(10);
      check(loads[load].split && loads[load].written == 4'b0100,
            "hit member written back while the stalled member waits");
      r_pct = 100;
      drain(5000);
      r_pct = 80;
    end

    // Throughput of split-check L1 hits from the eight gangs of two, in one
    // piece each as in the stream of lone-warp hits
    latency_min  = 10;
    latency_max  = 20;
    wb_ready_pct = 100;
    for (int count = 0; count < 200; count++) begin
      instr_tb_t instr;
      int warp_index;
      warp_index = 4 + count % 8;
      instr = global_instr(warp_index, OpLdg, 0, 0, 32'hffff);
      for (int lane = 0; lane < 16; lane++) begin
        instr.a[lane] = global_region(warp_index) + 3968 + 4 * lane;
      end
      if (count < 8) begin
        send(warp_index, instr);
      end else begin
        instr.lsplit = 1;
        stream_warps.push_back(warp_index);
        stream_instrs.push_back(instr);
      end
    end
    drain(5000);
    begin
      real rate;
      stream(rate);
      drain(5000);
      $display("input throughput, split-check L1 hits: %0.3f groups per cycle", rate);
      check(rate >= 0.9, $sformatf("split-check hit throughput %0.3f", rate));
    end
    wb_ready_pct = 80;
    latency_min  = 10;
    latency_max  = 120;

    // Reset in mid-traffic, then an access in the first cycle the input allows
    latency_min = 10;
    latency_max = 120;
    for (int warp_index = 4; warp_index < 12; warp_index++) begin
      send(warp_index, global_instr(warp_index, OpLdg, global_region(warp_index) + 3072, 0, 32'hff
           ));
    end
    rst_ni <= 1'b0;
    @(posedge clk);
    reads.delete();
    b_queue.delete();
    aw_queue.delete();
    w_data.delete();
    w_strb.delete();
    r_pending = 0;
    reads_outstanding = 0;
    data_reads_outstanding = 0;
    writes_outstanding = 0;
    foreach (read_busy[id]) read_busy[id] = 0;
    axi_rsp <= '0;
    expected_wb.delete();
    expected_faults.delete();
    expected_bars.delete();
    expected_lsplits.delete();
    model_global.delete();
    model_shared.delete();
    foreach (l2_mem[addr]) model_global[addr] = l2_mem[addr];
    for (int warp_index = 0; warp_index < Warps; warp_index++) warps[warp_index].faulted = 0;
    ord <= '0;
    fill_req <= '0;
    for (int warp_index = 0; warp_index < Warps; warp_index++) warps[warp_index].waiting = 0;
    ar_count = 0;
    r_last_count = 0;
    aw_count = 0;
    b_count = 0;
    wait_cycles(3);
    rst_ni <= 1'b1;
    smem_clear.valid <= 1'b1;
    smem_clear.granule_base <= 0;
    smem_clear.granule_count <= 32;
    clears_before = clear_done_count;
    @(posedge clk);
    smem_clear <= '0;
    warp = 5;
    send(warp, global_instr(warp, OpStg, global_region(warp) + 128, 32'haaaa_0000, 32'hff));
    send(warp, global_instr(warp, OpLdg, global_region(warp) + 128, 0, 32'hff));
    drain(5000);
    while (clear_done_count == clears_before) @(posedge clk);
    for (int count = 0; count < 200; count++) begin
      int choice;
      do choice = $urandom_range(Warps - 1); while (!warp_ready(choice));
      send(choice, random_instr(choice, 0));
    end
    drain(20000);

    // Stall watchdog at a limit of 64 cycles. AW and then AR are held low
    // past the limit, then the L2 answers a read after 300 cycles, and last
    // W is held low, which leaves the write unanswered as well.
    check_stalls("traffic at the reset limit", '0, '0);
    begin
      logic [31:0] line;
      warp = 5;
      line = global_region(warp) + 1024;
      fills_allowed = 0;
      latency_min = 10;
      latency_max = 20;
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      w_ready_pct = 100;
      r_pct = 100;
      b_pct = 100;
      watchdog_limit = 16'd64;
      drain(5000);
      check_stalls("before the stall cases", '0, '0);

      aw_ready_pct = 0;
      send(warp, global_instr(warp, OpStg, line, 32'hbbbb_0000, 32'hff));
      wait_cycles(300);
      aw_ready_pct = 100;
      drain(5000);
      check_stalls("AWREADY held low", 5'b00010, line);

      ar_ready_pct = 0;
      send(warp, global_instr(warp, OpLdg, line, 0, 32'hff));
      wait_cycles(300);
      ar_ready_pct = 100;
      drain(5000);
      check_stalls("ARREADY held low", 5'b00001, line);

      send(warp, global_instr(warp, OpStg, line, 32'hcccc_0000, 32'hff));
      drain(5000);
      check_stalls("store with a fast L2", '0, line);
      latency_min = 300;
      latency_max = 300;
      send(warp, global_instr(warp, OpLdg, line, 0, 32'hff));
      drain(5000);
      check_stalls("read answered after 300 cycles", 5'b01000, line);

      latency_min = 10;
      latency_max = 20;
      w_ready_pct = 0;
      send(warp, global_instr(warp, OpStg, line, 32'hdddd_0000, 32'hff));
      wait_cycles(300);
      w_ready_pct = 100;
      drain(5000);
      check_stalls("WREADY held low", 5'b10100, line);
      watchdog_limit = 16'd4096;
    end

    // Shared range on a gang of four, a lone warp, a pair in a 5 KB
    // allocation, a lone warp with none, and the gang with all 64 KB. The
    // 64 KB allocation covers the other CTAs' granules, which are cleared
    // first, so the gang's model of its words holds there.
    range_sweep(0, 32'h400);
    range_sweep(12, 32'h400);
    revive_cta(1, 8, 5 * 1024);
    range_sweep(4, 32'h400);
    revive_cta(1, 8, 8192);
    revive_cta(3, 24, 0);
    range_sweep(28, 32'h400);
    revive_cta(3, 24, 8192);
    clear_smem(8, 56);
    for (int cta = 1; cta < 4; cta++) model_shared.delete(cta);
    revive_cta(0, 0, 65536);
    range_sweep(0, 32'h8400);
    revive_cta(0, 0, 8192);
    clear_smem(8, 56);
    for (int cta = 1; cta < 4; cta++) model_shared.delete(cta);

    // Burst of corrected shared reads. Every lane of two gang loads reads
    // word 7 of its own 128-byte row, so all 64 words sit in bank 7 and every
    // access pass corrects one. With no scrub dropped, one read of each word
    // leaves the array clean.
    begin_case("smem_scrub_burst");
    begin
      int dirty;
      for (int half = 0; half < 2; half++) begin
        instr = global_instr(half, OpSts, 0, 32'h5c00_0000 + 32 * half, '1);
        for (int lane = 0; lane < 32; lane++) instr.a[lane] = 128 * (32 * half + lane) + 28;
        send(half, instr);
      end
      drain(2000);
      for (int row = 0; row < 64; row++) flip_smem(32 * row + 7, (5 * row + 1) % 39);
      for (int half = 0; half < 2; half++) begin
        instr = global_instr(half, OpLds, 0, 0, '1);
        for (int lane = 0; lane < 32; lane++) instr.a[lane] = 128 * (32 * half + lane) + 28;
        for (int lane = 0; lane < 32; lane++) expected_errors.push_back(ErrSmemCorrected);
        send(half, instr);
      end
      drain(5000);
      wait_cycles(10);
      check(expected_errors.size() == 0, $sformatf(
            "shared scrub burst: %0d corrected records missing", expected_errors.size()));
      dirty = 0;
      for (int row = 0; row < 64; row++) begin
        if (smem_code(32 * row + 7) != secded_encode(32'h5c00_0000 + row)) dirty++;
      end
      $display("shared scrub burst: %0d of 64 corrected words still hold their upset", dirty);
      check(dirty == 0, $sformatf(
            "shared scrub burst: %0d words not rewritten after one read of each", dirty));
    end
    end_case();

    // Fills offered with AR free and with AR held. A fill is taken in its
    // first cycle while the AR register is free. While a data read holds AR,
    // the fill waits, and it goes out ahead of a second data read that also
    // waits.
    begin_case("fill_ar_free_and_held");
    ar_ready_before = ar_ready_pct;
    latency_min = 20;
    latency_max = 40;
    for (int held = 0; held < 2; held++) begin
      for (int id = 0; id < 4; id++) begin
        int round;
        int sent_before;
        int waited;
        int order_before;
        int refusals_before;
        int refusals;
        bit read_waiting;
        bit refusals_right;
        bit order_right;
        logic [31:0] second_line;
        ifill_req_t request;
        round = 4 * held + id;
        drain(5000);
        ar_ready_pct = held ? 0 : 100;
        if (held) begin
          send(4, global_instr(4, OpLdg, FreshBase + 32'h5_0000 + 256 * round, 0, 32'hff));
          while (!axi_req.ar_valid) @(posedge clk);
          second_line = FreshBase + 32'h5_0000 + 256 * round + 128;
          send(5, global_instr(5, OpLdg, second_line, 0, 32'hff));
        end
        request = '0;
        request.valid = 1'b1;
        request.id = 2'(id);
        request.addr = FillBase + 32'h1_0000 + 128 * round;
        sent_before = fills_sent;
        order_before = ar_order.size();
        refusals_before = fill_refusals;
        @(negedge clk);
        fill_offer = request;

        // Held AR: the fill and the second read wait
        if (held) begin
          wait_cycles(20);
          read_waiting = dut.read_req_valid;
          check(fills_sent == sent_before && fill_req.valid, $sformatf(
                "round %0d: fill waits while a data read holds AR", round));
          check(read_waiting, $sformatf("round %0d: second read waits beside the fill", round));
          @(negedge clk);
          ar_ready_pct = 100;
        end

        waited = 0;
        while ((fill_busy[request.id] || fills_sent == sent_before || !idle ||
                reads.size() != 0 || any_waiting()) && waited < 1000) begin
          @(posedge clk);
          waited++;
        end
        check(fills_sent == sent_before + 1 && !fill_busy[request.id], $sformatf(
              "round %0d: fill taken and answered", round));
        check(idle && reads.size() == 0, $sformatf("round %0d: idle after the fill", round));

        // Refusals and AR order
        refusals = fill_refusals - refusals_before;
        if (held) begin
          refusals_right = refusals > 15;
          order_right = ar_order.size() == order_before + 3 &&
              ar_order[order_before+1] == (AxiFillIdBase | id) && ar_ids.exists(second_line) &&
              ar_ids[second_line].size() == 1 && ar_order[order_before+2] == ar_ids[second_line][0];
        end else begin
          refusals_right = refusals == 0;
          order_right = ar_order.size() == order_before + 1 &&
              ar_order[order_before] == (AxiFillIdBase | id);
        end
        check(refusals_right, $sformatf("round %0d: fill refused %0d cycles", round, refusals));
        check(order_right, $sformatf("round %0d: fill in its place among the ARs", round));
        ar_ready_pct = ar_ready_before;
      end
    end
    drain(5000);
    check(!fill_req.valid, "no fill request left over");
    latency_min = 10;
    latency_max = 120;
    end_case();

    // Coalescer waiting entry: an instruction with no lane behind a held one,
    // and a kill of the waiting instruction's CTA
    latency_min  = 10;
    latency_max  = 120;
    wb_ready_pct = 80;
    begin_case("coalesce_no_lane_load");
    coalesce_no_lane_case(0);
    end_case();
    begin_case("coalesce_no_lane_store");
    coalesce_no_lane_case(1);
    end_case();
    begin_case("coalesce_kill_waiting_load");
    coalesce_kill_case(0);
    end_case();
    begin_case("coalesce_kill_waiting_store");
    coalesce_kill_case(1);
    end_case();

    // Everything answered once
    wait_cycles(20);
    check(ar_count == r_last_count, $sformatf("reads answered %0d of %0d", r_last_count, ar_count));
    check(aw_count == b_count, $sformatf("writes answered %0d of %0d", b_count, aw_count));
    check(max_writes_outstanding <= 32, "write limit");
    check(fills_sent > 0, "instruction fills sent");
    check(cta_busy == '0, "no CTA busy at the end");
    foreach (model_global[addr]) begin
      check(l2_read(addr) == model_global[addr], $sformatf("final memory at %h", addr));
    end
    $display("load-split decisions %0d", decisions);
    check(decisions > 100, "decisions of the random split-check loads seen");
    $display("max reads in flight %0d (data %0d), max writes %0d", max_reads_outstanding,
             max_data_reads, max_writes_outstanding);
    $display("piece queue full %0d cycles, %0d pops while full, %0d cycles with a killed spare",
             queue_full_cycles, queue_full_pops, queue_killed_spare);
    check(queue_full_cycles > 0 && queue_full_pops > 0, "piece queue filled and popped while full");
    check(queue_killed_spare > 0, "piece of a killed CTA waited in the spare queue entry");
    $display(
        "coalescer waiting entry filled %0d cycles, %0d move-ups at a last piece, %0d cycles offered against a low ready",
        coalesce_waiting_cycles, coalesce_move_ups, coalesce_ready_low_offers);
    check(coalesce_waiting_cycles > 0 && coalesce_move_ups > 0 && coalesce_ready_low_offers > 0,
          "waiting entry filled, moved up and held the input");
    check(coalesce_ready_errors == 0, $sformatf(
          "coalescer ready high exactly while the waiting entry is empty (%0d cycles not)",
          coalesce_ready_errors
          ));
    check(
        coalesce_move_errors == 0, $sformatf(
        "waiting entry moves up exactly with the last piece (%0d cycles not)", coalesce_move_errors
        ));
    check(coalesce_no_lane_waits == 0, $sformatf(
          "%0d no-lane instructions waited", coalesce_no_lane_waits));
    foreach (known_cases[name]) begin
      check(cases_run.exists(name), $sformatf("known failure %s is a case of tb_gsc_lsu", name));
    end
    $display("%0d passed, %0d failed, %0d known failures", passed, failed, known_failed);
    if (failed != 0) $fatal(1, "failures");
    $finish;
  end

  // AXI_STALL records, checked per stall episode
  err_evt_t stall_records[$];

  always @(posedge clk) begin
    if (rst_ni) begin
      foreach (stall_err[channel]) begin
        if (stall_err[channel].valid) stall_records.push_back(stall_err[channel]);
      end
    end
  end

  // Expects one record of each channel in the mask and none of the others
  function automatic void check_stalls(string what, logic [AxiChannels-1:0] channels,
                                       logic [31:0] line);
    int count[AxiChannels];
    foreach (count[channel]) count[channel] = 0;
    foreach (stall_records[k]) begin
      err_evt_t record = stall_records[k];
      int channel = int'(record.rec.lane);
      logic [31:0] addr = (channel == AxiChanR || channel == AxiChanB) ? 32'd0 : line;
      check(record.irq && record.rec.cls == ErrAxiStall && record.rec.warp == '0 &&
            record.rec.cta == '0 && record.rec.syndrome == '0 && record.rec.resp == '0 &&
            record.rec.pc == '0 && channel < AxiChannels && record.rec.addr == addr,
            $sformatf("%s: stall record class %0d channel %0d addr %h", what, record.rec.cls,
                      channel, record.rec.addr));
      if (channel < AxiChannels) count[channel]++;
    end
    foreach (count[channel]) begin
      check(count[channel] == int'(channels[channel]), $sformatf(
            "%s: %0d stall records of channel %0d", what, count[channel], channel));
    end
    stall_records.delete();
  endfunction

  // Cycle watchdog. A normal run takes about 50,000 cycles, so a run past the
  // limit has hung, for example on a write that never completes.
  localparam longint CycleLimit = 400_000;

  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      $display("watchdog: no finish after %0d cycles", CycleLimit);
      $display("%0d passed, %0d failed, %0d known failures", passed, failed + 1, known_failed);
      $fatal(1, "watchdog");
    end
  end

endmodule
