// Issue test: instruction buffer, scoreboard and gang issue against collector,
// writeback and memory models
module tb_issue;

  import gsc_pkg::*;

  localparam gsc_cfg_t Cfg = GscFullCfg;
  localparam int Slices = 4;
  localparam int Collectors = 8;
  localparam int ProgramLength = 64;
  localparam int WatchFrom = 200;
  localparam int WatchTo = 600;
  localparam int RunCycles = 6000;
  localparam int KillCycle = 400;
  localparam int InvalidAt = 17;
  localparam int FillFaultAt = 23;
  localparam int GangInvalidAt = 30;
  localparam int LsuFaultAt = 20;
  localparam int SecondKillCycle = 437;
  localparam int FreeCycle = RunCycles - 100;
  localparam logic [6:0] InvalidOpcode = 7'h7f;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  // The slice schedulers below drive decode's scheduler side
  `define DECODE_WITH_SCHEDULERS
  `include "decode_dut.svh"

  issue_t [MaxSlices-1:0] issue;
  logic [MaxSlices-1:0] coll_free;
  perf_evt_t [MaxSlices-1:0] perf;
  logic [15:0] watchdog_limit;
  err_evt_t [MaxSlices-1:0] err;
  logic [MaxSlices-1:0][3:0] ord_held = '0;
  logic backlog = 1'b0;

  for (genvar s = 0; s < Slices; s++) begin : g_sched
    gsc_sched #(
        .Cfg  (Cfg),
        .Slice(s)
    ) dut_sched (
        .clk             (clk),
        .rst_ni          (rst_ni),
        .issue_o         (issue[s]),
        .coll_free_i     (coll_free[s]),
        .ord_held_i      (ord_held[s]),
        .ord_full_next_o (ord_full[s]),
        .stalled_o       (stalled[s]),
        .ord_claim_i     (ord_claim[s]),
        .backlog_i       (backlog),
        .quiesce_i       (quiesce),
        .perf_o          (perf[s]),
        .watchdog_limit_i(watchdog_limit),
        .err_o           (err[s]),
        .ready_i         (ready[s]),
        .gang_ready_i    (gang_ready[s]),
        .gang_held_i     (gang_held[s]),
        .gang_held_here_i(gang_held_here[s]),
        .gang_held_other_i(gang_held_other[s]),
        .head_i          (head[s]),
        .head_cta_i      (head_cta[s]),
        .gang_i          (gang[s]),
        .go_i            (go[s]),
        .take_i          (take[s]),
        .init_valid_i    (init_valid[s]),
        .init_slot_i     (init_slot),
        .kill_slots_i    (kill_slots[s]),
        .pick_valid_o    (pick_valid[s]),
        .pick_slot_o     (pick_slot[s]),
        .coll_free_o     (coll_free_out[s]),
        .stage_o         (stage[s]),
        .starve_o        (starve[s]),
        .gang_starve_o   (gang_starve[s])
    );
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  // A case listed in dv/known_failing.txt reports its failed checks as known
  // failures, which do not fail the testbench
  string case_name = "";
  bit case_known = 0;
  int case_failed = 0;
  int known_failed = 0;
  bit known_cases[string];
  bit cases_run[string];

  task automatic check(string what, bit ok);
    if (ok) begin
      passed++;
    end else if (case_known) begin
      known_failed++;
      case_failed++;
      if (case_failed <= 10) $display("KNOWN FAIL cycle %0d: %s", cycle, what);
    end else begin
      failed++;
      case_failed++;
      if (failed <= 25) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // Lines "unit-fe tb_issue CASE # reason" of the list given by +known_failing
  task automatic read_known_failing();
    string path;
    string line;
    int fd;
    if (!$value$plusargs("known_failing=%s", path)) begin
      check("known failure list given with +known_failing=FILE", 0);
      return;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check($sformatf("known failure list %s opens", path), 0);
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
      if (words.size() < 2 || words[0] != "unit-fe" || words[1] != "tb_issue") continue;
      check($sformatf("known failure line of tb_issue names one case (%0d words)", words.size()),
            words.size() == 3);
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

  // ---------------------------------------------------------------------------
  // Warps and their programs
  // ---------------------------------------------------------------------------

  typedef enum int {
    RoleNone,
    RoleLone,
    RoleLeader,
    RoleMember
  } role_e;

  role_e role[MaxWarps];
  gang_e width[MaxWarps];
  warp_t leader_of[MaxWarps];
  cta_t cta_of[MaxWarps];
  logic [63:0] code[MaxWarps][ProgramLength];
  pc_t base[MaxWarps];

  // Fetch and divergence model
  pc_t ctx_pc[MaxWarps];
  bit fetch_sent[MaxWarps];
  bit fetch_stopped[MaxWarps];
  int resume_at[MaxWarps];

  // Issue model
  int next_index[MaxWarps];
  bit finished[MaxWarps];
  bit halted[MaxWarps];
  bit killed[MaxWarps];
  bit pending_write[MaxWarps][NumRegs];
  int mem_blocked[MaxWarps];
  int issued_count = 0;
  int gang_issues = 0;
  int faults_seen = 0;
  int lanes_issued[Slices];
  int perf_issues[Slices];
  int perf_lanes[Slices];

  function automatic warp_t wid(int slice, int slot);
    return warp_id(slice_t'(slice), slot_t'(slot));
  endfunction

  function automatic logic [63:0] make(logic [6:0] code, bit imm_b, int rd, int ra, int rb, int rc,
                                       logic [31:0] imm);
    return {imm_b, code, 6'(rd), 6'(ra), 6'(rb), 6'(rc), imm};
  endfunction

  function automatic logic [63:0] random_instr();
    int kind;
    int rd, ra, rb, rc;
    kind = $urandom_range(0, 99);
    rd   = $urandom_range(0, 7);
    ra   = $urandom_range(0, 7);
    rb   = $urandom_range(0, 7);
    rc   = $urandom_range(0, 7);
    if (kind < 30) return make(OpAdd, $urandom_range(0, 1), rd, ra, rb, rc, $urandom);
    if (kind < 50) return make(OpFfma, 0, rd, ra, rb, rc, 0);
    if (kind < 58) return make(OpMovi, 0, rd, ra, rb, rc, $urandom);
    if (kind < 66) return make(OpLdg, 0, rd, ra, rb, rc, 32'h40);
    if (kind < 72) return make(OpStg, 0, rd, ra, rb, rc, 32'h80);
    if (kind < 76) return make(OpShfXor, 1, rd, ra, rb, rc, 32'd1);
    if (kind < 80) return make(OpBar, 0, rd, ra, rb, rc, 0);
    if (kind < 86) return make(OpRcp, 0, rd, ra, rb, rc, 0);
    return make(OpNop, 0, rd, ra, rb, rc, 0);
  endfunction

  function automatic int op_of(logic [63:0] word);
    return int'(word[62:56]);
  endfunction

  function automatic bit writes(logic [63:0] word);
    int op = op_of(word);
    return op == OpAdd || op == OpFfma || op == OpMovi || op == OpLdg || op == OpShfXor ||
        op == OpRcp;
  endfunction

  function automatic bit is_mem(logic [63:0] word);
    int op = op_of(word);
    return op == OpLdg || op == OpStg || op == OpShfXor;
  endfunction

  function automatic bit stops_fetch(logic [63:0] word);
    int op = op_of(word);
    return op == OpBar || op == OpExit || op == InvalidOpcode;
  endfunction

  // Registers the instruction reads or writes, as bits
  function automatic logic [NumRegs-1:0] touched(logic [63:0] word);
    logic [NumRegs-1:0] regs;
    int op = op_of(word);
    regs = '0;
    if (writes(word)) regs[word[55:50]] = 1'b1;
    if (op == OpAdd || op == OpFfma || op == OpLdg || op == OpStg || op == OpShfXor || op == OpRcp) begin
      regs[word[49:44]] = 1'b1;
    end
    if ((op == OpAdd && !word[63]) || op == OpFfma || op == OpStg) regs[word[43:38]] = 1'b1;
    if (op == OpFfma) regs[word[37:32]] = 1'b1;
    return regs;
  endfunction

  task automatic add_warp(warp_t w, role_e r, gang_e gw, warp_t leader, cta_t cta);
    role[w] = r;
    width[w] = gw;
    leader_of[w] = leader;
    cta_of[w] = cta;
    base[w] = 32'h0010_0000 + 32'h1000 * int'(w);
    ctx_pc[w] = base[w] + ((int'(w) % 3 == 1) ? 8 : 0);
    next_index[w] = (ctx_pc[w] - base[w]) / 8;
    for (int i = 0; i < ProgramLength - 1; i++) code[w][i] = random_instr();
    code[w][ProgramLength-1] = make(OpExit, 0, 0, 0, 0, 0, 0);
  endtask

  function automatic int member_count(gang_e gw);
    return (gw == GangFour) ? 4 : (gw == GangTwo) ? 2 : 1;
  endfunction

  function automatic gmask_t gang_mask(warp_t w);
    gmask_t mask;
    for (int m = 0; m < 4; m++) mask[8*m+:8] = 8'(8'hf0 ^ (int'(w) * 7 + m * 3));
    return mask;
  endfunction

  // ---------------------------------------------------------------------------
  // Collector, writeback and memory models
  // ---------------------------------------------------------------------------

  typedef struct {
    bit busy;
    slot_t slot;
    reg_t src[3];
    bit pending[3];
    bit write;
    reg_t rd;
    bit ordered;
    bit lsu;
  } collector_t;

  typedef struct {
    int due;
    int slice;
    slot_t slot;
    reg_t rd;
  } clear_t;

  typedef struct {
    int due;
    warp_t warp;
  } pass_t;

  collector_t coll[Slices][Collectors];
  warp_t ord_leaving[$];
  clear_t clears[$];
  pass_t passes[$];
  int stall_slice = -1;
  int watchdog_records = 0;

  // LSU model of the share cases. An LSU-path instruction stays in its
  // collectors until the LSU takes its group, one group every serve_every
  // cycles in issue order, and a load or store passes its address check two
  // cycles after that.
  typedef struct {
    slot_t slot;
    smask_t group;
    bit mem;
  } lsu_group_t;

  bit lsu_model = 0;
  int serve_every = 1;
  int serve_wait = 0;
  lsu_group_t lsu_queue[$];

  // With group_grants set, the ordered grant of a group the LSU takes names
  // every member slice at once, as the LSU's own grant does, so a pair can
  // issue its next ordered instruction as soon as a lone warp could
  bit group_grants = 0;
  lsu_group_t grant_queue[$];

  task automatic model_step();
    clear_t keep[$];
    pass_t keep_pass[$];
    bit bank_used[Slices][NumBanks];

    // Operand reads and dispatch
    for (int s = 0; s < Slices; s++) begin
      for (int c = 0; c < Collectors; c++) begin
        if (!coll[s][c].busy) continue;
        for (int k = 0; k < 3; k++) begin
          if (coll[s][c].pending[k] && $urandom_range(0, 2) == 0) coll[s][c].pending[k] = 0;
        end
        if (!coll[s][c].pending[0] && !coll[s][c].pending[1] && !coll[s][c].pending[2]) begin
          if (coll[s][c].lsu) continue;
          coll[s][c].busy = 0;
          if (coll[s][c].ordered) ord_leaving.push_back(wid(s, coll[s][c].slot));
          if (coll[s][c].write) begin
            clears.push_back('{cycle + $urandom_range(2, 9), s, coll[s][c].slot, coll[s][c].rd});
          end
        end
      end
    end

    // Ordered instructions leave one per cycle
    ord_gnt = '0;
    if (ord_leaving.size() > 0) begin
      warp_t leaving;
      leaving = ord_leaving.pop_front();
      ord_gnt = '{valid: 1'b1, credit: 1'b0, slot: leaving[4:0], group: smask_t'(1 << leaving[6:5])};
    end else if (grant_queue.size() > 0) begin
      lsu_group_t granted;
      granted = grant_queue.pop_front();
      ord_gnt = '{valid: 1'b1, credit: 1'b0, slot: granted.slot, group: granted.group};
    end

    // Scoreboard clears, one per bank and slice
    sb_clear = '0;
    foreach (bank_used[s, b]) bank_used[s][b] = 0;
    foreach (clears[i]) begin
      int b;
      b = (int'(clears[i].rd) + int'(clears[i].slot)) % NumBanks;
      if (clears[i].due <= cycle && !bank_used[clears[i].slice][b]) begin
        bank_used[clears[i].slice][b] = 1;
        sb_clear[clears[i].slice][b] = '{valid: 1'b1, slot: clears[i].slot, rd: clears[i].rd};
        pending_write[wid(clears[i].slice, clears[i].slot)][clears[i].rd] = 0;
      end else begin
        keep.push_back(clears[i]);
      end
    end
    clears   = keep;

    // Memory instructions pass their address check
    mem_pass = '0;
    foreach (passes[i]) begin
      if (passes[i].due <= cycle) begin
        mem_pass[passes[i].warp] = 1'b1;
        mem_blocked[passes[i].warp] = 0;
      end else begin
        keep_pass.push_back(passes[i]);
      end
    end
    passes = keep_pass;

    for (int s = 0; s < Slices; s++) begin
      for (int c = 0; c < Collectors; c++) begin
        coll_src[s][c].busy = coll[s][c].busy;
        coll_src[s][c].slot = coll[s][c].slot;
        for (int k = 0; k < 3; k++) begin
          coll_src[s][c].src[k] = coll[s][c].src[k];
          coll_src[s][c].pending[k] = coll[s][c].pending[k];
        end
      end
    end
  endtask

  task automatic allocate(int s, issue_t is, bit faults = 1'b0);
    for (int c = 0; c < Collectors; c++) begin
      if (!coll[s][c].busy) begin
        coll[s][c].busy = 1;
        coll[s][c].slot = is.slot;
        coll[s][c].src[0] = is.dec.ra;
        coll[s][c].src[1] = is.dec.rb;
        coll[s][c].src[2] = is.dec.rc;
        coll[s][c].pending[0] = is.dec.use_ra;
        coll[s][c].pending[1] = is.dec.use_rb;
        coll[s][c].pending[2] = is.dec.use_rc;
        coll[s][c].write = is.dec.wr_rd && !faults;
        coll[s][c].rd = is.dec.rd;
        coll[s][c].ordered = is.dec.pipe inside {PipeMem, PipeCtrl};
        coll[s][c].lsu = lsu_model && lsu_path(is.dec.pipe, is.dec.op);
        return;
      end
    end
    check("collector available for an accepted issue", 0);
  endtask

  task automatic lsu_step();
    lsu_group_t head;
    int member[Slices];
    serve_wait++;
    if (lsu_queue.size() == 0 || serve_wait < serve_every) return;
    head = lsu_queue[0];

    // The group leaves once every member collector has its operands
    for (int s = 0; s < Slices; s++) begin
      member[s] = -1;
      if (!head.group[s]) continue;
      for (int c = 0; c < Collectors; c++) begin
        if (coll[s][c].busy && coll[s][c].lsu && coll[s][c].slot == head.slot) member[s] = c;
      end
      check("LSU model: every member collector holds the group", member[s] >= 0);
      if (member[s] < 0) begin
        void'(lsu_queue.pop_front());
        return;
      end
      for (int k = 0; k < 3; k++) if (coll[s][member[s]].pending[k]) return;
    end

    for (int s = 0; s < Slices; s++) begin
      if (!head.group[s]) continue;
      coll[s][member[s]].busy = 0;
      if (!group_grants) ord_leaving.push_back(wid(s, head.slot));
      if (head.mem) passes.push_back('{cycle + 2, wid(s, head.slot)});
    end
    if (group_grants) grant_queue.push_back(head);
    void'(lsu_queue.pop_front());
    serve_wait = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Issue checks
  // ---------------------------------------------------------------------------

  warp_t lsu_fault_warp;
  warp_t stuck_warp;
  warp_t zombie_warp;
  int stuck_index = -1;
  int stuck_fault_due = -1;
  int lsu_fault_index = -1;
  int lsu_fault_due = -1;
  int lsu_fault_rd = -1;

  task automatic take_issues();
    for (int s = 0; s < Slices; s++) begin
      warp_t w;
      warp_t lead;
      logic [63:0] word;
      int index;
      bit faulting;
      bit lost;
      if (!issue[s].valid) continue;
      check("issue only with a free collector", coll_free[s]);
      w = wid(s, issue[s].slot);
      lead = leader_of[w];
      check("issue for a placed warp", role[w] != RoleNone && !killed[w]);
      check("no issue for a halted warp", !halted[lead]);
      index = (issue[s].pc - base[lead]) / 8;
      word  = code[lead][index];

      if (role[w] == RoleLone) begin
        check("lone group", issue[s].group == smask_t'(1 << s));
      end else begin
        smask_t expect_group;
        expect_group = (width[lead] == GangFour) ? 4'hf : smask_t'(2'b11 << lead[6:5]);
        check("gang group", issue[s].group == expect_group);
        for (int m = 0; m < Slices; m++) begin
          if (expect_group[m]) begin
            check("gang members issue together",
                  issue[m].valid && issue[m].slot == issue[s].slot &&
                  issue[m].pc == issue[s].pc && issue[m].group == issue[s].group);
          end
        end
      end
      check("member lanes", issue[s].mask == gang_mask(lead) [8*(s-int'(lead[6:5]))+:8]);
      check("no issue while a memory instruction is unchecked", mem_blocked[w] == 0);
      check("never an invalid instruction", op_of(word) != InvalidOpcode);

      // Hazards against the writes still outstanding and the sources not yet read
      check("no RAW or WAW hazard", (touched(word) & reg_vec(w)) == '0);
      if (writes(word)) begin
        for (int c = 0; c < Collectors; c++) begin
          for (int k = 0; k < 3; k++) begin
            check("no WAR hazard",
                  !(coll_src[s][c].busy && coll_src[s][c].slot == issue[s].slot &&
                  coll_src[s][c].pending[k] && coll_src[s][c].src[k] == word[55:50]));
          end
        end
      end
      check("decoded fields",
            issue[s].dec.rd == word[55:50] && issue[s].dec.ra == word[49:44] &&
            issue[s].dec.op == op_e'(word[62:56]));

      // The first memory instruction of its warp from LsuFaultAt on faults in the LSU
      faulting = w == lsu_fault_warp && is_mem(word) && index >= LsuFaultAt && lsu_fault_index < 0;
      lost = w == stuck_warp && is_mem(word);
      allocate(s, issue[s], faulting || lost);
      if (lost && stuck_index >= 0) begin
        stuck_fault_due = cycle + 6;
        if (stuck_fault_due == lsu_fault_due) stuck_fault_due++;
      end
      lanes_issued[s] += $countones(issue[s].mask);
      if (writes(word)) pending_write[w][word[55:50]] = 1;
      if (faulting) begin
        mem_blocked[w]  = 1;
        lsu_fault_index = index;
        lsu_fault_due   = cycle + $urandom_range(3, 20);
        if (writes(word)) lsu_fault_rd = int'(word[55:50]);
      end else if (lost && stuck_index < 0) begin
        mem_blocked[w] = 1;
        stuck_index = index;
        passes.push_back('{cycle + 9, w});
      end else if (lost) begin
        mem_blocked[w] = 1;
      end else if (is_mem(word)) begin
        mem_blocked[w] = 1;
        if (!lsu_model) passes.push_back('{cycle + $urandom_range(2, 25), w});
      end

      // Program order, checked once per group at its lowest slice
      if (s == int'(lead[6:5])) begin
        if (lsu_model && lsu_path(issue[s].dec.pipe, issue[s].dec.op)) begin
          lsu_queue.push_back('{slot: issue[s].slot, group: issue[s].group, mem: is_mem(word)});
        end
        check("program order", index == next_index[lead]);
        next_index[lead] = index + 1;
        issued_count++;
        if (role[w] != RoleLone) gang_issues++;
        if (op_of(word) == OpExit) finished[lead] = 1;
      end
    end
  endtask

  function automatic logic [NumRegs-1:0] reg_vec(warp_t w);
    logic [NumRegs-1:0] regs;
    for (int r = 0; r < NumRegs; r++) regs[r] = pending_write[w][r];
    return regs;
  endfunction

  // ---------------------------------------------------------------------------
  // Fetch model
  // ---------------------------------------------------------------------------

  warp_t fill_fault_warp;
  warp_t gang_fault_warp;
  longint fault_pc = -1;
  pc_t sent_pc[MaxWarps];
  bit stop_active[MaxWarps];
  pc_t stop_pc_of[MaxWarps];
  int stops_hit = 0;
  int empty_stops = 0;

  task automatic take_advance();
    warp_t w;
    int index;
    if (!adv.valid) return;
    w = adv.warp;
    check("advance for a fetched warp", fetch_sent[w]);
    fetch_sent[w] = 0;
    index = (adv.next_pc - base[w]) / 8;
    if (w == fill_fault_warp && fault_pc >= 0) begin
      check("advance after a failed fill holds fetch", adv.ctrl);
      fetch_stopped[w] = 1;
      return;
    end
    check("advance stops exactly at a control instruction",
          adv.ctrl == (index > 0 && adv.next_pc != sent_pc[w] && stops_fetch(code[w][index-1])));

    // Reconvergence point: the pair stops in front of it
    if (stop_active[w] && sent_pc[w] <= stop_pc_of[w]) begin
      check("advance never passes the stop PC", adv.next_pc <= stop_pc_of[w]);
      if (adv.next_pc == stop_pc_of[w]) begin
        check("stop is no control stop", !adv.ctrl);
        stops_hit++;
        if (sent_pc[w] == stop_pc_of[w]) begin
          stop_active[w] = 0;
          empty_stops++;
        end
        resume_at[w] = cycle + $urandom_range(1, 8);
      end
    end

    ctx_pc[w] = adv.next_pc;
    if (adv.ctrl) begin
      if (op_of(code[w][index-1]) == OpBar) resume_at[w] = cycle + $urandom_range(1, 10);
      else fetch_stopped[w] = 1;
    end
  endtask

  task automatic drive_fetch();
    fetch_pkt_t packet[2];
    int sent;
    packet[0] = '0;
    packet[1] = '0;
    sent = 0;
    for (int k = 0; k < MaxWarps && sent < 2; k++) begin
      warp_t w;
      int index;
      w = warp_t'((k + cycle * 5) % MaxWarps);
      if (role[w] != RoleLone && role[w] != RoleLeader) continue;
      if (!ibuf_empty[w] || fetch_sent[w] || fetch_stopped[w] || halted[w]) continue;
      if (killed[w] && w != zombie_warp) continue;
      if (resume_at[w] > cycle) continue;

      // A warp placed in this cycle takes no fetch yet
      if (warp_init.valid && warp_init.warp == w) continue;
      if ($urandom_range(0, 2) == 0) continue;
      index = (ctx_pc[w] - base[w]) / 8;
      packet[sent].valid = 1'b1;
      packet[sent].warp = w;
      packet[sent].split = 3'd0;
      packet[sent].pc = ctx_pc[w];
      packet[sent].count = ctx_pc[w][3] ? 2'd1 : 2'd2;
      packet[sent].instr[0] = code[w][index];
      if (!ctx_pc[w][3] && index + 1 < ProgramLength) packet[sent].instr[1] = code[w][index+1];
      packet[sent].mask = gang_mask(w);
      packet[sent].width = width[w];
      packet[sent].stop_valid = stop_active[w];
      packet[sent].stop_pc = stop_pc_of[w];
      if (w == fill_fault_warp && index + int'(packet[sent].count) > FillFaultAt) begin
        packet[sent].fault = 1'b1;
        packet[sent].resp = AxiSlverr;
        packet[sent].count = 2'd1;
        fault_pc = ctx_pc[w];
      end
      sent_pc[w] = ctx_pc[w];
      fetch_sent[w] = 1;
      sent++;
    end
    fetch = packet[0];
    fetch_odd = packet[1];
  endtask

  // ---------------------------------------------------------------------------
  // Ordered-path limit with gangs
  // ---------------------------------------------------------------------------

  // Slice 1 reports four collectors with ordered instructions for the first
  // LimitCycles cycles and two after that. A ganged ordered head that has
  // slice 1 among its members (the gang of four, the gang of two in slices 0
  // and 1) and a lone ordered head in slice 1 must wait for the release. The
  // gang of two in slices 2 and 3, a lone ordered head in slice 0 and a lone
  // ALU head in slice 1 must issue while slice 1 is still full. The window is
  // shorter than the 64-cycle starvation claim, which would change the rule.
  localparam int LimitCycles = 50;
  localparam int LimitSteps = 240;
  localparam int FullSlice = 1;

  typedef struct {
    warp_t warp;
    gang_e width;
    bit ordered;
    bit waits;
  } limit_warp_t;

  task automatic directed_ordered_limit();
    limit_warp_t cases[$];
    warp_t init_queue[$];
    int first_issue[MaxWarps];
    int fetched_at[MaxWarps];
    bit full_last;
    bit full_now;

    cases.push_back('{wid(0, 12), GangFour, 1, 1});
    cases.push_back('{wid(0, 14), GangTwo, 1, 1});
    cases.push_back('{wid(1, 15), GangOne, 1, 1});
    cases.push_back('{wid(2, 13), GangTwo, 1, 0});
    cases.push_back('{wid(0, 15), GangOne, 1, 0});
    cases.push_back('{wid(1, 16), GangOne, 0, 0});

    // Short programs: the head, four moves and an exit
    foreach (cases[index]) begin
      warp_t lead = cases[index].warp;
      int members = member_count(cases[index].width);
      for (int m = 0; m < members; m++) begin
        warp_t w = wid(int'(lead[6:5]) + m, int'(lead[4:0]));
        add_warp(w, (members == 1) ? RoleLone : (m == 0) ? RoleLeader : RoleMember,
                 cases[index].width, lead, 4'd5);
        init_queue.push_back(w);
      end
      ctx_pc[lead] = base[lead];
      next_index[lead] = 0;
      finished[lead] = 0;
      code[lead][0] = cases[index].ordered ? make(OpStg, 0, 0, 1, 2, 0, 32'h80) :
          make(OpAdd, 0, 3, 1, 2, 0, 0);
      for (int i = 1; i < 5; i++) code[lead][i] = make(OpMovi, 0, 4 + i % 4, 0, 0, 0, i);
      code[lead][5] = make(OpExit, 0, 0, 0, 0, 0, 0);
    end
    foreach (first_issue[w]) begin
      first_issue[w] = -1;
      fetched_at[w]  = -1;
    end

    full_last = 1;
    for (int step = 0; step < LimitSteps; step++) begin
      @(negedge clk);
      cycle++;
      take_advance();
      check("ordered limit: no fault", !fault.valid);
      for (int s = 0; s < Slices; s++) check("ordered limit: no watchdog record", !err[s].valid);

      model_step();
      warp_init = '0;
      if (init_queue.size() > 0) begin
        warp_t w;
        w = init_queue.pop_front();
        warp_init.valid = 1'b1;
        warp_init.warp = w;
        warp_init.cta = cta_of[w];
        warp_init.pc = ctx_pc[w];
      end
      kill = '0;
      kill_next = '0;
      cta_freed = '0;
      lsu_fault = '0;
      if (init_queue.size() == 0) drive_fetch();
      else begin
        fetch = '0;
        fetch_odd = '0;
      end
      foreach (cases[index]) begin
        warp_t lead = cases[index].warp;
        if (fetch_sent[lead] && fetched_at[lead] < 0) fetched_at[lead] = step;
      end

      // Slice 1 at the limit, the issue stage included
      full_now = step < LimitCycles;
      ord_held = '0;
      ord_held[FullSlice] = full_now ? 4'd4 : 4'd2;
      for (int s = 0; s < Slices; s++) begin
        int free;
        free = 0;
        for (int c = 0; c < Collectors; c++) free += !coll[s][c].busy;
        coll_free[s] = free > 0;
      end

      #1;
      take_issues();

      // An issue in this cycle was loaded in the last one
      foreach (cases[index]) begin
        warp_t lead = cases[index].warp;
        if (!issue[lead[6:5]].valid || issue[lead[6:5]].slot != lead[4:0]) continue;
        if (first_issue[lead] < 0) first_issue[lead] = step;
        if (cases[index].waits && cases[index].ordered && first_issue[lead] == step) begin
          check($sformatf("ordered limit: warp %0d issued its ordered head while slice %0d was full",
                          lead, FullSlice), !full_last);
        end
      end
      full_last = full_now;
    end

    foreach (cases[index]) begin
      warp_t lead = cases[index].warp;
      $display("ordered limit: warp %0d fetched at %0d, first issue at %0d", lead, fetched_at[lead],
               first_issue[lead]);
      check($sformatf("ordered limit: warp %0d fetched well before the release", lead),
            fetched_at[lead] >= 0 && fetched_at[lead] + 15 < LimitCycles);
      if (cases[index].waits) begin
        check($sformatf("ordered limit: warp %0d issued soon after the release", lead),
              first_issue[lead] >= LimitCycles && first_issue[lead] < LimitCycles + 30);
      end else begin
        check($sformatf("ordered limit: warp %0d issued while slice %0d was full", lead, FullSlice),
              first_issue[lead] >= 0 && first_issue[lead] < LimitCycles);
      end
      check($sformatf("ordered limit: warp %0d finished", lead), finished[lead]);
    end
    ord_held = '0;
  endtask


  // ---------------------------------------------------------------------------
  // Performance events and the watchdog under memory backpressure
  // ---------------------------------------------------------------------------

  // The expected event of each slice follows from what the testbench
  // drives: which slice has no collector, which share is full, whether the
  // LSU input has a backlog, and which warps are placed. Slices 1 and 2 keep
  // their share full throughout, so the lone stores of slice 2 (slots 20 to
  // 23) and the store of the gang of two in slots 24 of slices 0 and 1 stay
  // held. A lone ALU warp then joins slice 2, and once the shares are
  // released the gang of four in slot 20 runs its moves while slice 1 has no
  // collector for 100 cycles.
  localparam int PerfSettle = 1000;
  localparam int PerfBlockFrom = 40;
  localparam int PerfBlockTo = 140;
  localparam int PerfPhase = 150;
  localparam int PerfWatchLimit = 100;

  int perf_stalls[Slices];
  int perf_memstalls[Slices];
  int perf_holds[Slices];
  int perf_records;
  int perf_first_record;

  bit perf_share_full;

  task automatic perf_step(ref warp_t init_queue[$], input int block_slice);
    @(negedge clk);
    cycle++;
    take_advance();
    check("performance events: no fault", !fault.valid);
    for (int s = 0; s < Slices; s++) begin
      if (err[s].valid) begin
        perf_records++;
        if (perf_first_record < 0) perf_first_record = cycle;
        check("performance events: watchdog record names a held store",
              err[s].rec.cls == ErrWatchdog && (s == 2 || s == 0));
      end
      perf_stalls[s] += perf[s].stall;
      perf_memstalls[s] += perf[s].memstall;
      perf_holds[s] += perf[s].hold;
      check("performance events: one event per slice and cycle",
            int'(perf[s].stall) + int'(perf[s].memstall) + int'(perf[s].hold) <= 1);
    end
    model_step();
    warp_init = '0;
    if (init_queue.size() > 0) begin
      warp_t w;
      w = init_queue.pop_front();
      warp_init.valid = 1'b1;
      warp_init.warp = w;
      warp_init.cta = cta_of[w];
      warp_init.pc = ctx_pc[w];
    end
    kill = '0;
    kill_next = '0;
    cta_freed = '0;
    lsu_fault = '0;
    drive_fetch();
    ord_held = '0;
    if (perf_share_full) begin
      ord_held[1] = 4'd4;
      ord_held[2] = 4'd4;
    end
    for (int s = 0; s < Slices; s++) begin
      int free;
      free = 0;
      for (int c = 0; c < Collectors; c++) free += !coll[s][c].busy;
      coll_free[s] = free > 0 && s != block_slice;
    end
    #1;
    take_issues();
  endtask

  task automatic setup_perf_warp(warp_t lead, gang_e gw, logic [63:0] body, int length);
    int members = member_count(gw);
    for (int m = 0; m < members; m++) begin
      warp_t w = wid(int'(lead[6:5]) + m, int'(lead[4:0]));
      add_warp(w, (members == 1) ? RoleLone : (m == 0) ? RoleLeader : RoleMember, gw, lead, 4'd6);
    end
    ctx_pc[lead] = base[lead];
    next_index[lead] = 0;
    finished[lead] = 0;
    for (int i = 0; i < ProgramLength; i++) code[lead][i] = make(OpExit, 0, 0, 0, 0, 0, 0);
    for (int i = 0; i < length; i++) begin
      code[lead][i] = (op_of(body) == OpMovi) ? make(OpMovi, 0, i % 8, 0, 0, 0, i) : body;
    end
  endtask

  function automatic void perf_clear();
    for (int s = 0; s < Slices; s++) begin
      perf_stalls[s] = 0;
      perf_memstalls[s] = 0;
      perf_holds[s] = 0;
    end
  endfunction

  task automatic directed_perf_events();
    warp_t init_queue[$];
    warp_t alu_warp;
    warp_t four_lead;
    warp_t pair_lead;
    int start;

    four_lead = wid(0, 20);
    pair_lead = wid(0, 24);
    alu_warp = wid(2, 25);
    setup_perf_warp(four_lead, GangFour, make(OpMovi, 0, 0, 0, 0, 0, 0), 30);
    for (int t = 21; t < 24; t++) begin
      setup_perf_warp(wid(2, t), GangOne, make(OpStg, 0, 0, 1, 2, 0, 32'h80), 40);
    end
    setup_perf_warp(pair_lead, GangTwo, make(OpStg, 0, 0, 1, 2, 0, 32'h80), 40);
    code[pair_lead][0] = make(OpMovi, 0, 3, 0, 0, 0, 1);
    setup_perf_warp(alu_warp, GangOne, make(OpMovi, 0, 0, 0, 0, 0, 0), 40);
    for (int t = 21; t < 24; t++) init_queue.push_back(wid(2, t));
    init_queue.push_back(wid(0, 24));
    init_queue.push_back(wid(1, 24));

    // The stores reach their heads while the shares are full
    perf_share_full = 1'b1;
    backlog = 1'b1;
    watchdog_limit = 16'd0;
    perf_records = 0;
    perf_first_record = -1;
    repeat (60) perf_step(init_queue, -1);

    // Held stores with a backlog: memory stalls, watchdog counts stand still
    watchdog_limit = 16'(PerfWatchLimit);
    perf_clear();
    for (int n = 0; n < PerfPhase; n++) perf_step(init_queue, -1);
    for (int s = 0; s < 3; s++) begin
      check($sformatf("held stores with a backlog: slice %0d counts a memory stall in every cycle (%0d)",
                      s, perf_memstalls[s]), perf_memstalls[s] == PerfPhase);
    end
    check("held stores with a backlog: no stall or hold",
          perf_stalls[0] + perf_stalls[1] + perf_stalls[2] + perf_holds[0] + perf_holds[1] +
          perf_holds[2] == 0);
    check("held stores with a backlog: slice 3 counts nothing",
          perf_stalls[3] + perf_memstalls[3] + perf_holds[3] == 0);
    check("held stores with a backlog: no watchdog record", perf_records == 0);

    // Under quiesce the counts stand still, so no record comes although the
    // stores wait three times the limit without a backlog
    backlog = 1'b0;
    quiesce = 1'b1;
    for (int n = 0; n < 3 * PerfWatchLimit; n++) perf_step(init_queue, -1);
    check("held stores under quiesce: no watchdog record", perf_records == 0);
    quiesce = 1'b0;

    // Without the backlog the same cycles are stalls, and the counts run
    backlog = 1'b0;
    start = cycle;
    perf_clear();
    for (int n = 0; n < PerfPhase; n++) perf_step(init_queue, -1);
    for (int s = 0; s < 3; s++) begin
      check($sformatf("held stores without a backlog: slice %0d stalls in every cycle (%0d)", s,
                      perf_stalls[s]), perf_stalls[s] == PerfPhase && perf_memstalls[s] == 0);
    end
    $display("performance events: first watchdog record %0d cycles after the backlog cleared",
             perf_first_record - start);
    check("held stores without a backlog: watchdog records at the limit",
          perf_records >= 1 && perf_first_record - start >= PerfWatchLimit - 5 &&
          perf_first_record - start <= PerfWatchLimit + 10);

    // An ALU warp issues beside the held stores: every issue is a hold
    backlog = 1'b1;
    watchdog_limit = 16'd0;
    init_queue.push_back(alu_warp);
    perf_clear();
    for (int n = 0; n < PerfPhase; n++) begin
      perf_step(init_queue, -1);
      check("ALU beside held stores: a hold exactly in the issue cycles of slice 2",
            perf[2].hold == perf[2].issue);
    end
    check($sformatf("ALU beside held stores: %0d holds", perf_holds[2]), perf_holds[2] >= 20);

    // Release the share and let everything finish
    perf_share_full = 1'b0;
    backlog = 1'b0;
    for (int n = 0; n < 2000; n++) begin
      perf_step(init_queue, -1);
      if (finished[alu_warp] && finished[pair_lead] && finished[wid(2, 21)] &&
          finished[wid(2, 22)] && finished[wid(2, 23)]) break;
    end
    check("performance events: every warp finished once the share was released",
          finished[alu_warp] && finished[pair_lead] && finished[wid(2, 21)]);

    // Gang of four blocked by slice 1: a stall in every member slice, also
    // in those with free collectors
    for (int s = 0; s < Slices; s++) init_queue.push_back(wid(s, 20));
    perf_clear();
    for (int n = 0; n < PerfBlockTo; n++) begin
      perf_step(init_queue, (n >= PerfBlockFrom) ? 1 : -1);
      if (n == PerfBlockFrom + 10) perf_clear();
    end
    for (int s = 0; s < Slices; s++) begin
      check($sformatf("gang blocked by slice 1: slice %0d stalls in every cycle (%0d of %0d)", s,
                      perf_stalls[s], PerfBlockTo - PerfBlockFrom - 11),
            perf_stalls[s] == PerfBlockTo - PerfBlockFrom - 11);
      check($sformatf("gang blocked by slice 1: slice %0d counts no memory stall or hold", s),
            perf_memstalls[s] == 0 && perf_holds[s] == 0);
    end
    for (int n = 0; n < PerfSettle && !finished[four_lead]; n++) perf_step(init_queue, -1);
    check("gang of four finished once slice 1 had collectors", finished[four_lead]);
    ord_held = '0;
  endtask

  // ---------------------------------------------------------------------------
  // Starvation claim of a gang beside lone heads of its member slices
  // ---------------------------------------------------------------------------

  // Slice 1 keeps its share full for ClaimFull cycles, so a gang of four whose
  // head is a store waits past the 64-cycle starvation claim. Lone store warps
  // in slices 0, 2 and 3 issue until the claim and are then held until the
  // gang's store has issued, except for the one turn that each takes once it
  // has starved itself. The gang's moves after its store must go ahead of the
  // lone heads, each well inside one starvation period of its fetch.
  localparam int ClaimFull = 170;
  localparam int ClaimSteps = 600;
  localparam int ClaimSlack = 10;
  localparam int ClaimMoves = 8;
  localparam int ClaimIssueWithin = 16;
  localparam int ClaimStores = 12;

  task automatic directed_gang_claim();
    warp_t init_queue[$];
    warp_t gang_lead;
    warp_t lone[3];
    int lone_slice[3];
    int fetched_at;
    int packet_at;
    int store_issue;
    int finished_at;
    int slow_issues;
    bit sent_last;
    int lone_before[3];
    int lone_held[3];
    bit full_last;
    bit full_now;

    gang_lead = wid(0, 26);
    lone_slice = '{0, 2, 3};
    foreach (lone[index]) begin
      lone[index] = wid(lone_slice[index], 27);
      setup_claim_warp(lone[index], GangOne, 4'd7);
      for (int i = 0; i < ClaimStores; i++) begin
        code[lone[index]][i] = make(OpStg, 0, 0, 1, 2, 0, 32'h80);
      end
      init_queue.push_back(lone[index]);
      lone_before[index] = 0;
      lone_held[index] = 0;
    end
    setup_claim_warp(gang_lead, GangFour, 4'd7);
    code[gang_lead][0] = make(OpStg, 0, 0, 1, 2, 0, 32'h80);
    for (int i = 1; i <= ClaimMoves; i++) code[gang_lead][i] = make(OpMovi, 0, 8 + i, 0, 0, 0, i);
    for (int s = 0; s < Slices; s++) init_queue.push_back(wid(s, 26));

    watchdog_limit = 16'd0;
    backlog = 1'b0;
    fetched_at = -1;
    packet_at = -1;
    store_issue = -1;
    finished_at = -1;
    slow_issues = 0;
    sent_last = 0;
    full_last = 1;
    for (int step = 0; step < ClaimSteps; step++) begin
      @(negedge clk);
      cycle++;
      take_advance();
      check("gang claim: no fault", !fault.valid);
      model_step();
      warp_init = '0;
      if (init_queue.size() > 0) begin
        warp_t w;
        w = init_queue.pop_front();
        warp_init.valid = 1'b1;
        warp_init.warp = w;
        warp_init.cta = cta_of[w];
        warp_init.pc = ctx_pc[w];
      end
      kill = '0;
      kill_next = '0;
      cta_freed = '0;
      lsu_fault = '0;
      if (init_queue.size() == 0) drive_fetch();
      else begin
        fetch = '0;
        fetch_odd = '0;
      end
      if (fetch_sent[gang_lead] && !sent_last) packet_at = step;
      if (fetch_sent[gang_lead] && fetched_at < 0) fetched_at = step;
      sent_last = fetch_sent[gang_lead];

      full_now = step < ClaimFull;
      ord_held = '0;
      ord_held[1] = full_now ? 4'd4 : 4'd0;
      for (int s = 0; s < Slices; s++) begin
        int free;
        free = 0;
        for (int c = 0; c < Collectors; c++) free += !coll[s][c].busy;
        coll_free[s] = free > 0;
      end

      #1;
      take_issues();

      // Gang store and moves
      if (issue[0].valid && issue[0].slot == gang_lead[4:0]) begin
        if (store_issue < 0) begin
          store_issue = step;
          check("gang claim: gang store issued only after slice 1 left its limit", !full_last);
        end else if (step - packet_at > ClaimIssueWithin) begin
          slow_issues++;
        end
        if (finished[gang_lead] && finished_at < 0) finished_at = step;
      end

      // Lone stores before the claim and while it holds
      foreach (lone[index]) begin
        int s = lone_slice[index];
        if (!issue[s].valid || issue[s].slot != lone[index][4:0]) continue;
        if (fetched_at >= 0 && step < fetched_at + 64) lone_before[index]++;
        if (fetched_at >= 0 && step >= fetched_at + 64 + ClaimSlack && store_issue < 0) begin
          lone_held[index]++;
        end
      end
      full_last = full_now;
    end

    $display("gang claim: gang fetched at %0d, store at %0d, finished at %0d", fetched_at,
             store_issue, finished_at);
    check("gang claim: gang fetched early",
          fetched_at >= 0 && fetched_at + 64 + ClaimSlack < ClaimFull);
    check("gang claim: gang store issued soon after the release",
          store_issue >= ClaimFull && store_issue < ClaimFull + 30);
    foreach (lone[index]) begin
      check($sformatf("gang claim: lone warp %0d issued before the claim", lone[index]),
            lone_before[index] > 0);
      check($sformatf("gang claim: lone warp %0d took one turn while the gang claimed (%0d issues)",
                      lone[index], lone_held[index]), lone_held[index] <= 1);
      check($sformatf("gang claim: lone warp %0d finished", lone[index]), finished[lone[index]]);
    end
    check("gang claim: gang finished", finished_at >= 0);
    check($sformatf("gang claim: %0d later gang instructions issued over %0d cycles after fetch",
                    slow_issues, ClaimIssueWithin), slow_issues == 0);
    ord_held = '0;
  endtask

  task automatic setup_claim_warp(warp_t lead, gang_e gw, cta_t cta);
    int members = member_count(gw);
    for (int m = 0; m < members; m++) begin
      warp_t w = wid(int'(lead[6:5]) + m, int'(lead[4:0]));
      add_warp(w, (members == 1) ? RoleLone : (m == 0) ? RoleLeader : RoleMember, gw, lead, cta);
    end
    ctx_pc[lead] = base[lead];
    next_index[lead] = 0;
    finished[lead] = 0;
    for (int i = 0; i < ProgramLength; i++) code[lead][i] = make(OpExit, 0, 0, 0, 0, 0, 0);
  endtask

  // ---------------------------------------------------------------------------
  // Turns at the LSU-path share
  // ---------------------------------------------------------------------------

  // Each slice's share count comes from the LSU model, or from share_forced
  // where that is not negative. A kill of the CTA kill_cta is announced in
  // this cycle and takes effect in the next, as gsc_cta announces it.
  localparam int OrdLimit = 4;
  localparam int StarveCycles = 64;

  int share_forced[Slices];
  int share_blocked = -1;
  bit share_records_allowed = 0;
  warp_t share_records[$];
  int share_pending_kill = -1;

  task automatic share_step(ref warp_t init_queue[$], input int kill_cta = -1,
                            input int quiesce_now = -1);
    @(negedge clk);
    cycle++;
    if (quiesce_now >= 0) quiesce = quiesce_now[0];
    take_advance();
    check("share turns: no fault", !fault.valid);
    for (int s = 0; s < Slices; s++) begin
      if (!err[s].valid) continue;
      share_records.push_back(err[s].rec.warp);
      check($sformatf("share turns: no watchdog record (warp %0d)", err[s].rec.warp),
            share_records_allowed);
    end

    model_step();
    warp_init = '0;
    if (init_queue.size() > 0) begin
      warp_t w;
      w = init_queue.pop_front();
      warp_init.valid = 1'b1;
      warp_init.warp = w;
      warp_init.cta = cta_of[w];
      warp_init.pc = ctx_pc[w];
    end
    kill = '0;
    kill_next = '0;
    if (share_pending_kill >= 0) begin
      kill = '{valid: 1'b1, cta: cta_t'(share_pending_kill)};
      cta_dead[share_pending_kill] = 1'b1;
    end
    if (kill_cta >= 0) kill_next = '{valid: 1'b1, cta: cta_t'(kill_cta)};
    share_pending_kill = kill_cta;
    cta_freed = '0;
    lsu_fault = '0;
    if (init_queue.size() == 0) drive_fetch();
    else begin
      fetch = '0;
      fetch_odd = '0;
    end

    // A collector that the LSU takes in this cycle still counts
    for (int s = 0; s < Slices; s++) begin
      int held;
      int free;
      held = 0;
      free = 0;
      for (int c = 0; c < Collectors; c++) begin
        held += int'(coll[s][c].busy && coll[s][c].lsu);
        free += int'(!coll[s][c].busy);
      end
      ord_held[s]  = 4'((share_forced[s] >= 0) ? share_forced[s] : held);
      coll_free[s] = free > 0 && s != share_blocked;
    end
    lsu_step();
    #1;
    take_issues();
  endtask

  // A slot used by an earlier case starts afresh in the fetch and issue models
  task automatic setup_share_warp(warp_t lead, gang_e gw, cta_t cta);
    setup_claim_warp(lead, gw, cta);
    for (int m = 0; m < member_count(gw); m++) begin
      warp_t w = wid(int'(lead[6:5]) + m, int'(lead[4:0]));
      fetch_sent[w] = 0;
      fetch_stopped[w] = 0;
      stop_active[w] = 0;
      resume_at[w] = 0;
      halted[w] = 0;
      killed[w] = 0;
      mem_blocked[w] = 0;
      for (int r = 0; r < NumRegs; r++) pending_write[w][r] = 0;
    end
  endtask

  function automatic logic [63:0] store_word();
    return make(OpStg, 0, 0, 1, 2, 0, 32'h80);
  endfunction

  function automatic bit gang_store_at(int s, smask_t group);
    return issue[s].valid && issue[s].group == group && issue[s].dec.op == OpStg;
  endfunction

  // Case 61 of the design review. Quiesce holds issue while four gangs of
  // four and a lone warp of slice 1 reach a store at their heads, so every
  // head has starved and the shares are empty when it ends. The lone store
  // has starved, so at most one gang store may enter slice 1 before it.
  localparam int QuiesceCycles = 120;
  localparam int QuiesceSteps = 400;
  localparam int QuiesceFetchSlack = 10;
  localparam int QuiesceLoneWithin = 8;

  task automatic directed_quiesce_turns();
    warp_t init_queue[$];
    warp_t four_lead[4];
    warp_t lone;
    int lone_fetched;
    int lone_issue;
    int gang_stores_before;
    int gang_stores;

    begin_case("quiesce_turns");
    lone = wid(1, 24);
    setup_share_warp(lone, GangOne, 4'd8);
    code[lone][0] = store_word();
    init_queue.push_back(lone);
    foreach (four_lead[n]) begin
      four_lead[n] = wid(0, 20 + n);
      setup_share_warp(four_lead[n], GangFour, 4'd8);
      code[four_lead[n]][0] = store_word();
      for (int s = 0; s < Slices; s++) init_queue.push_back(wid(s, 20 + n));
    end

    lsu_model   = 1;
    serve_every = 2;
    serve_wait  = 0;
    foreach (share_forced[s]) share_forced[s] = -1;
    watchdog_limit = 16'd0;
    backlog = 1'b0;
    lone_fetched = -1;
    lone_issue = -1;
    gang_stores_before = 0;
    gang_stores = 0;

    for (int step = 0; step < QuiesceSteps; step++) begin
      quiesce = step < QuiesceCycles;
      share_step(init_queue);
      if (fetch_sent[lone] && lone_fetched < 0) lone_fetched = step;
      for (int s = 0; s < Slices; s++) begin
        check("quiesce turns: no issue under quiesce", !issue[s].valid || !quiesce);
      end

      if (gang_store_at(1, 4'hf)) begin
        gang_stores++;
        if (lone_issue < 0) gang_stores_before++;
      end
      if (issue[1].valid && issue[1].slot == lone[4:0] && lone_issue < 0) lone_issue = step;
    end
    quiesce = 1'b0;

    $display("quiesce turns: lone store fetched at %0d, issued at %0d after %0d gang stores",
             lone_fetched, lone_issue, gang_stores_before);
    check("quiesce turns: the lone store starved before the quiesce ended",
          lone_fetched >= 0 && lone_fetched + StarveCycles + QuiesceFetchSlack <= QuiesceCycles);
    check("quiesce turns: at most one gang store in slice 1 before the lone store",
          gang_stores_before <= 1);
    check("quiesce turns: the lone store issued soon after the quiesce",
          lone_issue >= QuiesceCycles && lone_issue <= QuiesceCycles + QuiesceLoneWithin);
    check("quiesce turns: every gang stored", gang_stores == 4);
    check("quiesce turns: the lone warp finished", finished[lone]);
    foreach (four_lead[n]) begin
      check($sformatf("quiesce turns: gang %0d finished", four_lead[n]), finished[four_lead[n]]);
    end
    lsu_model = 0;
    end_case();
  endtask

  // Case 63 of the design review. Slice 1 keeps its share full while its only
  // lone store starves and raises the lone claim, and a pair of slices 0
  // and 1 waits with a store. The lone warp's CTA is killed, and once the
  // share is released slice 1 must show room and let the pair's store in.
  localparam int KilledFull = 160;
  localparam int KilledAt = 120;
  localparam int KilledSteps = 260;
  localparam int KilledPairWithin = 10;
  localparam int KilledCta = 10;

  task automatic directed_lone_claimant_killed();
    warp_t init_queue[$];
    warp_t lone;
    warp_t pair_lead;
    bit claim_seen;
    int pair_issue;
    int full_after;

    begin_case("lone_claimant_killed");
    lone = wid(1, 25);
    pair_lead = wid(0, 26);
    setup_share_warp(lone, GangOne, cta_t'(KilledCta));
    code[lone][0] = store_word();
    setup_share_warp(pair_lead, GangTwo, 4'd11);
    code[pair_lead][0] = store_word();
    init_queue.push_back(lone);
    init_queue.push_back(wid(0, 26));
    init_queue.push_back(wid(1, 26));

    lsu_model = 0;
    watchdog_limit = 16'd0;
    backlog = 1'b0;
    claim_seen = 0;
    pair_issue = -1;
    full_after = 0;

    for (int step = 0; step < KilledSteps; step++) begin
      foreach (share_forced[s]) share_forced[s] = 0;
      share_forced[1] = (step < KilledFull) ? OrdLimit : 0;
      if (step == KilledAt) killed[lone] = 1;
      share_step(init_queue, (step == KilledAt) ? KilledCta : -1);

      if (step < KilledAt && g_sched[1].dut_sched.lone_claim_q) claim_seen = 1;
      if (step >= KilledFull + 2 && ord_full[1]) full_after++;
      if (gang_store_at(0, 4'b0011) && pair_issue < 0) pair_issue = step;
    end

    $display("lone claimant killed: pair store at %0d, slice 1 full after the release %0d",
             pair_issue, full_after);
    check("lone claimant killed: the lone store starved and raised the lone claim before the kill",
          claim_seen);
    check("lone claimant killed: slice 1 never full after the release", full_after == 0);
    check("lone claimant killed: the pair's store entered soon after the release",
          pair_issue >= KilledFull && pair_issue <= KilledFull + KilledPairWithin);
    check("lone claimant killed: the pair finished", finished[pair_lead]);
    check("lone claimant killed: the killed warp never issued", next_index[lone] == 0);
    end_case();
  endtask

  // Case 65 of the design review. Eight pairs in each half stream stores
  // against a share of four, so pairs starve as well. The LSU takes one
  // group every PairServe cycles in issue order, and the two halves' shares
  // open at different times. A gang of four with two stores is placed into
  // the streams. Once a store of the gang has starved, at most one more pair
  // store may enter each half before it.
  localparam int PairsPerHalf = 8;
  localparam int PairFirst = 12;
  localparam int PairStores = 10;
  localparam int PairServe = 10;
  localparam int FourSlot = 28;
  localparam int FourPlaceAt = 200;
  localparam int FourMoves = 4;
  localparam int FourSteps = 3000;

  // From the head to the starvation flag, the claim and the hold flop
  localparam int HoldSlack = 6;

  // After the gang has starved, each half has at most OrdLimit + 1 pair
  // stores queued at the LSU, and every share has room once the LSU has taken
  // one group of each half. IssueSlack covers the cycle that a freed
  // collector still counts, the hold flop, and the load into the issue stage.
  localparam int IssueSlack = 6;
  localparam int FourBound = StarveCycles + HoldSlack + 2 * (OrdLimit + 1) * PairServe + IssueSlack;

  task automatic directed_four_beside_pairs();
    warp_t init_queue[$];
    warp_t four_lead;
    int head_since[2];
    int store_issue[2];
    int pairs_after[2][2];
    bit done;

    begin_case("four_beside_pairs");
    for (int h = 0; h < 2; h++) begin
      for (int n = 0; n < PairsPerHalf; n++) begin
        warp_t lead = wid(2 * h, PairFirst + n);
        setup_share_warp(lead, GangTwo, 4'd12);
        for (int i = 0; i < PairStores; i++) code[lead][i] = store_word();
        init_queue.push_back(lead);
        init_queue.push_back(wid(2 * h + 1, PairFirst + n));
      end
    end
    four_lead = wid(0, FourSlot);
    setup_share_warp(four_lead, GangFour, 4'd13);
    code[four_lead][0] = store_word();
    for (int i = 1; i <= FourMoves; i++) code[four_lead][i] = make(OpMovi, 0, 8 + i, 0, 0, 0, i);
    code[four_lead][FourMoves+1] = store_word();

    lsu_model = 1;
    serve_every = PairServe;
    serve_wait = 0;
    foreach (share_forced[s]) share_forced[s] = -1;
    watchdog_limit = 16'd0;
    backlog = 1'b0;
    foreach (head_since[k]) begin
      head_since[k]  = -1;
      store_issue[k] = -1;
      pairs_after[k] = '{0, 0};
    end

    for (int step = 0; step < FourSteps; step++) begin
      if (step == FourPlaceAt) begin
        for (int s = 0; s < Slices; s++) init_queue.push_back(wid(s, FourSlot));
      end
      share_step(init_queue);
      if (step >= FourPlaceAt && fetch_sent[four_lead] && head_since[0] < 0) head_since[0] = step;

      if (issue[0].valid && issue[0].slot == FourSlot && issue[0].group == 4'hf) begin
        int index = (issue[0].pc - base[four_lead]) / 8;
        if (index == 0) store_issue[0] = step;
        if (index == FourMoves) head_since[1] = step;
        if (index == FourMoves + 1) store_issue[1] = step;
      end

      // Pair stores after a store of the gang has starved
      for (int h = 0; h < 2; h++) begin
        if (!gang_store_at(2 * h, smask_t'(2'b11 << (2 * h)))) continue;
        for (int k = 0; k < 2; k++) begin
          if (head_since[k] >= 0 && store_issue[k] < 0 &&
              step >= head_since[k] + StarveCycles + HoldSlack) begin
            pairs_after[k][h]++;
          end
        end
      end

      done = finished[four_lead];
      for (int h = 0; h < 2; h++) begin
        for (int n = 0; n < PairsPerHalf; n++) done &= finished[wid(2*h, PairFirst+n)];
      end
      if (done) break;
    end

    for (int k = 0; k < 2; k++) begin
      $display("four beside pairs: gang store %0d at its head from %0d, issued at %0d (bound %0d)",
               k, head_since[k], store_issue[k], FourBound);
      $display("four beside pairs: pair stores after gang store %0d starved %0d and %0d", k,
               pairs_after[k][0], pairs_after[k][1]);
      check(
          "four beside pairs: gang store within its bound of its head",
          head_since[k] >= 0 && store_issue[k] >= 0 && store_issue[k] - head_since[k] <= FourBound);
      for (int h = 0; h < 2; h++) begin
        check("four beside pairs: at most one pair store in a half after the gang store starved",
              pairs_after[k][h] <= 1);
      end
    end
    check("four beside pairs: the gang and every pair finished", done);
    lsu_model = 0;
    end_case();
  endtask

  // Case 66 of the design review. Slice 3 has no free collector for
  // StallWindow steps while a lone move waits in its issue stage, and its
  // lone store starves behind a full share and raises the lone claim. A gang
  // of four with a store starves behind slice 3, beside a pair of slices 0
  // and 1 and lone warps there that stream stores. Only slice 3's warps and
  // the gang of four may reach the watchdog limit, everything in slices 0
  // and 1 finishes inside the window, and afterwards slice 3's lone store
  // enters before the gang's store.
  localparam int StallFrom = 10;
  localparam int StallWindow = 400;
  localparam int StallSteps = 700;
  localparam int StallPairStores = 10;
  localparam int StallLoneStores = 12;
  localparam int StallServe = 3;

  task automatic directed_stalled_slice();
    warp_t init_queue[$];
    warp_t mover;
    warp_t lone_stalled;
    warp_t four_lead;
    warp_t pair_lead;
    warp_t lone[2];
    int lone_stalled_issue;
    int four_issue;
    int done_at;

    begin_case("stalled_slice");
    mover = wid(3, 21);
    lone_stalled = wid(3, 22);
    four_lead = wid(0, 23);
    pair_lead = wid(0, 24);
    setup_share_warp(mover, GangOne, 4'd14);
    for (int i = 0; i < ProgramLength - 1; i++) begin
      code[mover][i] = make(OpMovi, 0, 8 + i % 8, 0, 0, 0, i);
    end
    setup_share_warp(lone_stalled, GangOne, 4'd14);
    code[lone_stalled][0] = store_word();
    setup_share_warp(four_lead, GangFour, 4'd14);
    code[four_lead][0] = store_word();
    setup_share_warp(pair_lead, GangTwo, 4'd14);
    for (int i = 0; i < StallPairStores; i++) code[pair_lead][i] = store_word();
    init_queue.push_back(mover);
    init_queue.push_back(lone_stalled);
    for (int s = 0; s < Slices; s++) init_queue.push_back(wid(s, 23));
    init_queue.push_back(wid(0, 24));
    init_queue.push_back(wid(1, 24));
    foreach (lone[k]) begin
      lone[k] = wid(k, 27);
      setup_share_warp(lone[k], GangOne, 4'd14);
      for (int i = 0; i < StallLoneStores; i++) code[lone[k]][i] = store_word();
      init_queue.push_back(lone[k]);
    end

    lsu_model = 1;
    serve_every = StallServe;
    serve_wait = 0;
    watchdog_limit = 16'd150;
    backlog = 1'b0;
    share_records.delete();
    share_records_allowed = 1;
    lone_stalled_issue = -1;
    four_issue = -1;
    done_at = -1;

    for (int step = 0; step < StallSteps; step++) begin
      foreach (share_forced[s]) share_forced[s] = -1;
      share_forced[3] = (step < StallFrom + StallWindow) ? OrdLimit : -1;
      share_blocked = (step >= StallFrom && step < StallFrom + StallWindow) ? 3 : -1;
      share_step(init_queue);

      if (issue[3].valid && issue[3].slot == lone_stalled[4:0] && lone_stalled_issue < 0) begin
        lone_stalled_issue = step;
      end
      if (gang_store_at(0, 4'hf) && issue[0].slot == four_lead[4:0] && four_issue < 0) begin
        four_issue = step;
      end
      if (done_at < 0 && finished[pair_lead] && finished[lone[0]] && finished[lone[1]]) begin
        done_at = step;
      end
    end
    share_blocked = -1;
    share_records_allowed = 0;

    $display("stalled slice: slices 0 and 1 done at %0d, slice 3's lone store at %0d, gang store at %0d, %0d records",
             done_at, lone_stalled_issue, four_issue, share_records.size());
    foreach (share_records[k]) begin
      check($sformatf("stalled slice: no record for warp %0d of slices 0 and 1", share_records[k]),
            share_records[k] != pair_lead && share_records[k] != wid(1, 24) &&
            share_records[k] != lone[0] && share_records[k] != lone[1]);
    end
    check("stalled slice: slices 0 and 1 finished inside the window",
          done_at >= 0 && done_at < StallFrom + StallWindow);
    check("stalled slice: slice 3's lone store entered after the window and before the gang's store",
          lone_stalled_issue >= StallFrom + StallWindow && four_issue > lone_stalled_issue);
    check("stalled slice: slice 3's warps and the gang finished",
          finished[mover] && finished[lone_stalled] && finished[four_lead]);
    watchdog_limit = 16'd0;
    lsu_model = 0;
    end_case();
  endtask

  // Case 67 of the design review. Two gangs of four and a pair of slices 0
  // and 1 starve behind slice 1's full share, beside lone store streams in
  // slices 2 and 3. Once the share opens, the first store of a gang of four
  // gives the pair the turn, and that store then waits in the issue stages
  // for TurnBlock steps because slice 1 has no free collector. No gang may
  // claim slices 2 and 3 unless a slice showed its limit, so the gang of four
  // held only by the turn does not. The pair's store goes before the second
  // gang's store, and lone stores enter slices 2 and 3 as soon as their
  // stages are free.
  //
  // Case 68 runs the same with a backlog, a watchdog limit of TurnLimit and
  // a longer wait. The gang held only by the turn counts as held by a claim,
  // so its watchdog count runs on and it gives a record, and slices 2 and 3
  // count no memory stall while the first gang waits in their stages.
  localparam int TurnFull = 150;
  localparam int TurnBlock = 30;
  localparam int TurnCountBlock = 60;
  localparam int TurnLimit = 40;
  localparam int TurnSteps = 600;
  localparam int TurnLoneWithin = 4;
  localparam int TurnLoneStores = 40;
  localparam int TurnServe = 2;

  task automatic directed_turn_without_claim(string name, int block, bit counts);
    warp_t init_queue[$];
    warp_t four_lead[2];
    warp_t pair_lead;
    warp_t lone[2];
    logic [Slices-1:0] full_seen[$];
    int block_from;
    int first_store;
    int first_slot;
    int pair_issue;
    int second_issue;
    int lone_after[2];
    int claims_without_limit;
    int stalls;
    int memstalls;
    bit second_record;

    begin_case(name);
    foreach (four_lead[n]) begin
      four_lead[n] = wid(0, 16 + n);
      setup_share_warp(four_lead[n], GangFour, 4'd5);
      code[four_lead[n]][0] = store_word();
      for (int s = 0; s < Slices; s++) init_queue.push_back(wid(s, 16 + n));
    end
    pair_lead = wid(0, 18);
    setup_share_warp(pair_lead, GangTwo, 4'd5);
    code[pair_lead][0] = store_word();
    init_queue.push_back(wid(0, 18));
    init_queue.push_back(wid(1, 18));
    foreach (lone[k]) begin
      lone[k] = wid(2 + k, 29);
      setup_share_warp(lone[k], GangOne, 4'd5);
      for (int i = 0; i < TurnLoneStores; i++) code[lone[k]][i] = store_word();
      init_queue.push_back(lone[k]);
      lone_after[k] = -1;
    end

    lsu_model = 1;
    serve_every = TurnServe;
    serve_wait = 0;
    watchdog_limit = counts ? 16'(TurnLimit) : 16'd0;
    backlog = counts;
    share_records.delete();
    share_records_allowed = counts;
    stalls = 0;
    memstalls = 0;
    block_from = -1;
    first_store = -1;
    first_slot = -1;
    pair_issue = -1;
    second_issue = -1;
    claims_without_limit = 0;

    for (int step = 0; step < TurnSteps; step++) begin
      foreach (share_forced[s]) share_forced[s] = -1;
      share_forced[1] = (step < TurnFull) ? OrdLimit : -1;
      share_blocked = (block_from >= 0 && step >= block_from && step < block_from + block) ? 1 : -1;
      share_step(init_queue);
      full_seen.push_back(ord_full);
      if (share_blocked == 1) begin
        for (int s = 2; s < Slices; s++) begin
          stalls += int'(perf[s].stall);
          memstalls += int'(perf[s].memstall);
        end
      end

      // The first gang of four's store is handed to the stages in this step
      if (block_from < 0 && step >= TurnFull && gang[1].valid && gang[1].group == 4'hf &&
          gang[1].dec.op == OpStg) begin
        block_from = step + 1;
        first_slot = int'(gang[1].slot);
      end

      // A claim in this cycle was formed from the limits shown two steps ago
      if (block_from >= 0 && second_issue < 0 && step >= 2 && full_seen[step-2] == '0) begin
        claims_without_limit += int'(g_sched[2].dut_sched.claim_q) +
            int'(g_sched[3].dut_sched.claim_q);
      end

      if (gang_store_at(0, 4'hf)) begin
        if (int'(issue[0].slot) == first_slot && first_store < 0) first_store = step;
        else if (int'(issue[0].slot) != first_slot && second_issue < 0) second_issue = step;
      end
      if (gang_store_at(0, 4'b0011) && pair_issue < 0) pair_issue = step;
      foreach (lone[k]) begin
        if (first_store >= 0 && lone_after[k] < 0 && issue[2+k].valid &&
            issue[2+k].slot == lone[k][4:0] && step > first_store) begin
          lone_after[k] = step;
        end
      end
    end
    share_blocked = -1;
    share_records_allowed = 0;
    second_record = 0;
    foreach (share_records[k]) begin
      foreach (four_lead[n]) begin
        if (share_records[k] == four_lead[n] && int'(four_lead[n][4:0]) != first_slot) begin
          second_record = 1;
        end
      end
    end

    $display("%s: block from %0d, first gang store %0d, pair store %0d, second gang store %0d, lone stores %0d %0d, %0d claims without a limit, %0d stalls and %0d memory stalls in slices 2 and 3, %0d records",
             name, block_from, first_store, pair_issue, second_issue, lone_after[0], lone_after[1],
             claims_without_limit, stalls, memstalls, share_records.size());
    check("turn without claim: a gang of four's store waited in the stages",
          block_from >= TurnFull && first_store >= block_from + block);
    check("turn without claim: no claim of slices 2 and 3 without a limit shown",
          claims_without_limit == 0);
    check("turn without claim: the pair's store went before the second gang's store",
          pair_issue >= 0 && second_issue > pair_issue);
    foreach (lone[k]) begin
      check($sformatf("turn without claim: a lone store entered slice %0d at once", 2 + k),
            lone_after[k] > first_store && lone_after[k] <= first_store + TurnLoneWithin);
    end
    check("turn without claim: every warp finished",
          finished[four_lead[0]] && finished[four_lead[1]] && finished[pair_lead] &&
          finished[lone[0]] && finished[lone[1]]);
    if (counts) begin
      check("turn counts as claim: the gang held only by the turn gave a record", second_record);
      check("turn counts as claim: slices 2 and 3 counted stalls and no memory stall",
            stalls > 0 && memstalls == 0);
    end
    watchdog_limit = 16'd0;
    backlog = 1'b0;
    lsu_model = 0;
    end_case();
  endtask

  // Case 71 of the design review. Three gangs of four and four pairs in each
  // half stream stores beside a lone warp of slice 1 that stores too. The LSU
  // model takes one group every FpServe cycles, so every gang starves. The
  // CTA of a pair of slices 0 and 1 is killed right after a store of a gang
  // of four, which gives that half the turn. A gang has starved once its
  // leader slot has shown gang ready for StarveCycles cycles in a row, and
  // every gang LSU-path instruction handed to the stages after that is
  // checked against the counts of the rule. Under a backlog no watchdog
  // record may come.
  localparam int FpFours = 3;
  localparam int FpPairs = 4;
  localparam int FpGangs = FpFours + 2 * FpPairs;
  localparam int FpStores = 12;
  localparam int FpLoneStores = 4;
  localparam int FpServe = 10;
  localparam int FpKillAfter = 150;
  localparam int FpKillCta = 15;
  localparam int FpSteps = 4000;

  typedef struct {
    int step;
    int gang;
    int since;
  } fp_issue_t;

  // Gangs of four come first, then the pairs of each half
  function automatic int fp_half(int g);
    return (g < FpFours) ? -1 : (g - FpFours) / FpPairs;
  endfunction

  task automatic directed_fours_and_pairs_turns();
    warp_t init_queue[$];
    warp_t lead[FpGangs];
    warp_t lone;
    int ready_since[FpGangs];
    fp_issue_t entered[$];
    int kill_gang;
    int kill_at;
    int late;
    int over;
    logic [FpFours-1:0] fours_starved;
    bit done;

    begin_case("fours_and_pairs_turns");
    for (int g = 0; g < FpGangs; g++) begin
      int h = fp_half(g);
      gang_e gw = (h < 0) ? GangFour : GangTwo;
      lead[g] = (h < 0) ? wid(0, 12 + g) : wid(2 * h, 15 + (g - FpFours) % FpPairs);
      setup_share_warp(lead[g], gw, cta_t'((g == FpFours) ? FpKillCta : 9));
      for (int i = 0; i < FpStores; i++) code[lead[g]][i] = store_word();
      for (int m = 0; m < member_count(gw); m++) begin
        init_queue.push_back(wid(int'(lead[g][6:5]) + m, int'(lead[g][4:0])));
      end
      ready_since[g] = -1;
    end
    lone = wid(1, 30);
    setup_share_warp(lone, GangOne, 4'd9);
    for (int i = 0; i < FpLoneStores; i++) code[lone][i] = store_word();
    init_queue.push_back(lone);

    lsu_model = 1;
    serve_every = FpServe;
    serve_wait = 0;
    foreach (share_forced[s]) share_forced[s] = -1;
    watchdog_limit = 16'd4096;
    backlog = 1'b1;
    kill_gang = FpFours;
    kill_at = -1;

    for (int step = 0; step < FpSteps; step++) begin
      int kill_cta = -1;
      if (kill_at < 0 && entered.size() > 0 && entered[$].step == step - 1 &&
          entered[$].gang < FpFours && step >= FpKillAfter && !finished[lead[kill_gang]]) begin
        kill_at = step;
        kill_cta = FpKillCta;
        killed[lead[kill_gang]] = 1;
        killed[wid(1, int'(lead[kill_gang][4:0]))] = 1;
      end
      share_step(init_queue, kill_cta);

      // Gangs handed to the stages, and the ready runs of the rest
      for (int g = 0; g < FpGangs; g++) begin
        int s = int'(lead[g][6:5]);
        bit loaded = gang[s].valid && gang[s].slot == lead[g][4:0] &&
            gang[s].group == ((fp_half(g) < 0) ? 4'hf : smask_t'(2'b11 << s));
        if (loaded && lsu_path(gang[s].dec.pipe, gang[s].dec.op)) begin
          entered.push_back('{step: step, gang: g, since: ready_since[g]});
        end
        if (loaded || !gang_ready[s][lead[g][4:0]]) ready_since[g] = -1;
        else if (ready_since[g] < 0) ready_since[g] = step;
      end

      done = finished[lone];
      for (int g = 0; g < FpGangs; g++) done &= finished[lead[g]] || g == kill_gang;
      if (done) break;
    end

    // Gang instructions that went ahead of each one after its gang starved
    late = 0;
    over = 0;
    fours_starved = '0;
    foreach (entered[e]) begin
      int starved_at = entered[e].since + StarveCycles + HoldSlack;
      int fours = 0;
      int pairs[2] = '{0, 0};
      int h = fp_half(entered[e].gang);
      if (entered[e].since < 0 || entered[e].step <= starved_at) continue;
      late++;
      if (h < 0) fours_starved[entered[e].gang] = 1'b1;
      for (int f = 0; f < e; f++) begin
        if (entered[f].step <= starved_at) continue;
        if (fp_half(entered[f].gang) < 0) fours++;
        else pairs[fp_half(entered[f].gang)]++;
      end
      if (h < 0) begin
        if (fours > FpFours - 1 || pairs[0] > fours + 1 || pairs[1] > fours + 1) begin
          over++;
          if (over <= 5) begin
            $display("fours and pairs: gang %0d at %0d after %0d fours and %0d and %0d pairs",
                     entered[e].gang, entered[e].step, fours, pairs[0], pairs[1]);
          end
        end
      end else if (fours > FpPairs) begin
        over++;
        if (over <= 5) begin
          $display("fours and pairs: pair %0d at %0d after %0d fours", entered[e].gang,
                   entered[e].step, fours);
        end
      end
    end

    $display("fours and pairs: %0d gang LSU-path instructions, %0d after their gang starved, %0d over a count, kill at %0d",
             entered.size(), late, over, kill_at);
    check("fours and pairs: every gang of four starved", fours_starved == '1);
    check("fours and pairs: every gang instruction within the counts of the rule", over == 0);
    check("fours and pairs: the pair's CTA was killed", kill_at >= 0);
    check("fours and pairs: every gang and the lone warp finished", done);
    check("fours and pairs: the killed pair stopped",
          !finished[lead[kill_gang]] && next_index[lead[kill_gang]] < FpStores);
    watchdog_limit = 16'd0;
    backlog = 1'b0;
    lsu_model = 0;
    end_case();
  endtask

  // Case 69 of the design review. Slice 1 keeps its share full while its lone
  // warp's store starves and raises the lone claim, and a gang of four with a
  // store starves after it, so the gang begins to claim while the lone claim
  // stands. Once the share opens, slice 1 may take k + 1 lone stores before
  // the gang's store, where k is 0 here. In the second run slice 2 has no free
  // collector in the cycle after the lone store is picked, while a lone move
  // waits in its stage, so the gang's turn can lapse. During a lapse
  // the lone stores enter freely until the share is full, and the count of
  // k + 1 starts again. The move warp is set up and placed shortly before the
  // share opens, so it still issues then and the fetch model does not fetch
  // for its slot before the placement.
  localparam int CountFull = 150;
  localparam int CountSteps = 400;
  localparam int CountLoneStores = 16;
  localparam int CountMoverLead = 20;

  task automatic directed_claim_counts();
    warp_t init_queue[$];
    warp_t lone;
    warp_t four_lead;
    warp_t mover;
    int lone_before;
    int four_issue;
    int lone_issue;
    int lone_pick;
    int blocked_at;

    begin_case("claim_counts");
    lone = wid(1, 29);
    four_lead = wid(0, 31);
    mover = wid(2, 30);
    for (int run = 0; run < 2; run++) begin
      setup_share_warp(lone, GangOne, 4'd6);
      for (int i = 0; i < CountLoneStores; i++) code[lone][i] = store_word();
      setup_share_warp(four_lead, GangFour, 4'd6);
      code[four_lead][0] = store_word();
      init_queue.push_back(lone);
      for (int s = 0; s < Slices; s++) init_queue.push_back(wid(s, 31));

      lsu_model = 1;
      serve_every = 2;
      serve_wait = 0;
      watchdog_limit = 16'd0;
      backlog = 1'b0;
      lone_before = 0;
      four_issue = -1;
      lone_issue = -1;
      lone_pick = -1;
      blocked_at = -1;

      for (int step = 0; step < CountSteps; step++) begin
        foreach (share_forced[s]) share_forced[s] = -1;
        share_forced[1] = (step < CountFull) ? OrdLimit : -1;
        if (step == CountFull - CountMoverLead) begin
          setup_share_warp(mover, GangOne, 4'd6);
          for (int i = 0; i < ProgramLength - 1; i++) begin
            code[mover][i] = make(OpMovi, 0, 8 + i % 8, 0, 0, 0, i);
          end
          init_queue.push_back(mover);
        end
        share_blocked = (run == 1 && lone_pick >= 0 && step == lone_pick + 1) ? 2 : -1;
        if (share_blocked == 2) blocked_at = step;
        share_step(init_queue);

        if (pick_valid[1] && !gang[1].valid && pick_slot[1] == lone[4:0] && lone_pick < 0 &&
            step >= CountFull) begin
          lone_pick = step;
        end
        if (issue[1].valid && issue[1].slot == lone[4:0] && issue[1].group == 4'b0010) begin
          if (lone_issue < 0) lone_issue = step;
          if (four_issue < 0) lone_before++;
        end
        if (gang_store_at(0, 4'hf) && issue[0].slot == four_lead[4:0] && four_issue < 0) begin
          four_issue = step;
        end
      end

      $display("claim counts, run %0d: first lone store at %0d, slice 2 blocked at %0d, gang store at %0d after %0d lone stores",
               run, lone_issue, blocked_at, four_issue, lone_before);
      check($sformatf("claim counts, run %0d: the share opened before any store", run),
            lone_issue >= CountFull && four_issue >= CountFull);
      if (run == 0) begin
        check("claim counts: at most k + 1 lone stores before the gang's store", lone_before <= 1);
      end else begin
        check("claim counts: after a lapse, at most a full share and k + 1 more",
              lone_before <= 1 + OrdLimit + 1);
      end
      check($sformatf("claim counts, run %0d: the lone warp finished (%0d of %0d)", run,
                      next_index[lone], CountLoneStores + 1), finished[lone]);
      check($sformatf("claim counts, run %0d: the gang finished", run), finished[four_lead]);
      check($sformatf("claim counts, run %0d: the move warp finished (%0d of %0d)", run,
                      next_index[mover], ProgramLength), finished[mover]);
    end
    share_blocked = -1;
    lsu_model = 0;
    end_case();
  endtask

  // A lone store at a leader slot of slice 0 starves behind a full share,
  // while lone warps at the same slot of slices 1 to 3 stream stores. No
  // gang is placed there, so decode claims no slice and the other slices
  // keep issuing their stores through the whole wait.
  localparam int LeaderFull = 160;
  localparam int LeaderSteps = 320;
  localparam int LeaderSlot = 27;
  localparam int LeaderStreams = 16;
  localparam int LeaderCta = 12;

  task automatic directed_lone_at_leader();
    warp_t init_queue[$];
    warp_t lone[Slices];
    int starved_at;
    int claims;
    int lone_issue;
    int stores_after[Slices];

    begin_case("lone_at_leader");
    for (int s = 0; s < Slices; s++) begin
      lone[s] = wid(s, LeaderSlot);
      setup_share_warp(lone[s], GangOne, cta_t'(LeaderCta));
      for (int i = 0; i < ((s == 0) ? 1 : LeaderStreams); i++) code[lone[s]][i] = store_word();
      init_queue.push_back(lone[s]);
      stores_after[s] = 0;
    end

    lsu_model = 0;
    watchdog_limit = 16'd0;
    backlog = 1'b0;
    starved_at = -1;
    claims = 0;
    lone_issue = -1;

    for (int step = 0; step < LeaderSteps; step++) begin
      foreach (share_forced[s]) share_forced[s] = 0;
      share_forced[0] = (step < LeaderFull) ? OrdLimit : 0;
      share_step(init_queue);

      if (starved_at < 0 && g_sched[0].dut_sched.starving[LeaderSlot]) starved_at = step;
      if (ord_claim != '0) claims++;
      if (issue[0].valid && issue[0].slot == slot_t'(LeaderSlot) && lone_issue < 0) begin
        lone_issue = step;
      end
      for (int s = 1; s < Slices; s++) begin
        if (starved_at >= 0 && step < LeaderFull && issue[s].valid &&
            issue[s].slot == slot_t'(LeaderSlot) && issue[s].dec.op == OpStg) begin
          stores_after[s]++;
        end
      end
    end

    $display("lone at leader: store starved at %0d, issued at %0d, %0d claims, stores after it starved %0d %0d %0d",
             starved_at, lone_issue, claims, stores_after[1], stores_after[2], stores_after[3]);
    check("lone at leader: the store starved behind the full share",
          starved_at >= 0 && starved_at < LeaderFull);
    check("lone at leader: no slice claimed", claims == 0);
    for (int s = 1; s < Slices; s++) begin
      check($sformatf("lone at leader: slice %0d stored while the store starved", s),
            stores_after[s] > 0);
      check($sformatf("lone at leader: slice %0d finished", s), finished[lone[s]]);
    end
    check("lone at leader: the store issued once the share opened", lone_issue >= LeaderFull);
    check("lone at leader: the starved warp finished", finished[lone[0]]);
    end_case();
  endtask

  // Cases 72 and 73 of the design review. The turns see a gang as starved
  // one cycle after its flag rises. In the first arrangement a gang of four
  // starves behind slice 3's full share while pairs of slices 0 and 1 stream
  // stores. From the cycle of the gang's flag until its store, at most two
  // pair stores may enter that half. In the second, two gangs of four wait
  // behind slice 3 and hold a pair of slices 0 and 1 until it starves too.
  // From the cycle of the pair's flag until its store, at most two stores of
  // gangs of four may enter. Each arrangement runs at several offsets, and
  // one of the runs must reach the edge that the late view allows.
  localparam int EdgeRuns = 8;
  localparam int EdgeOpenRuns = 5;
  localparam int EdgeSteps = 900;
  localparam int EdgePairs = 6;
  localparam int EdgePairFirst = 12;
  localparam int EdgePairStores = 40;
  localparam int EdgeFourSlot = 20;
  localparam int EdgeFourAt = 10;
  localparam int EdgeRelease = 200;
  localparam int EdgeFourStores = 4;
  localparam int EdgeHeldAt = 120;
  localparam int EdgeLeadSlot = 21;
  localparam int EdgeHeldSlot = 23;
  localparam cta_t EdgeCta = 4'd4;

  function automatic bit pair_lsu_entry(int half, int slot = -1);
    return gang[2*half].valid && gang[2*half].group == smask_t'(2'b11 << (2 * half)) &&
        lsu_path(gang[2*half].dec.pipe, gang[2*half].dec.op) &&
        (slot < 0 || int'(gang[2*half].slot) == slot);
  endfunction

  function automatic bit four_lsu_entry(int slot = -1);
    return gang[0].valid && gang[0].group == 4'hf && lsu_path(gang[0].dec.pipe, gang[0].dec.op) &&
        (slot < 0 || int'(gang[0].slot) == slot);
  endfunction

  task automatic directed_turns_after_the_flag();
    warp_t init_queue[$];
    bit pair_edge;
    bit four_edge;
    bit done;

    begin_case("turns_after_the_flag");
    lsu_model = 1;
    group_grants = 1;
    serve_every = 1;
    serve_wait = 0;
    watchdog_limit = 16'd0;
    backlog = 1'b0;
    pair_edge = 0;
    four_edge = 0;

    // A gang of four starves beside streaming pairs
    for (int run = 0; run < EdgeRuns; run++) begin
      warp_t four_lead = wid(0, EdgeFourSlot);
      int flag_at = -1;
      int four_at = -1;
      int pairs_after = 0;
      bit at_flag = 0;
      bit after_flag = 0;

      // The gang of four is set up at its placement
      finished[four_lead] = 0;

      for (int n = 0; n < EdgePairs; n++) begin
        warp_t lead = wid(0, EdgePairFirst + n);
        setup_share_warp(lead, GangTwo, EdgeCta);
        for (int i = 0; i < EdgePairStores; i++) code[lead][i] = store_word();
        init_queue.push_back(lead);
        init_queue.push_back(wid(1, EdgePairFirst + n));
      end

      for (int step = 0; step < EdgeSteps; step++) begin
        if (step == EdgeFourAt + run) begin
          setup_share_warp(four_lead, GangFour, EdgeCta);
          code[four_lead][0] = store_word();
          for (int s = 0; s < Slices; s++) init_queue.push_back(wid(s, EdgeFourSlot));
        end
        foreach (share_forced[s]) share_forced[s] = 0;
        share_forced[3] = (step < EdgeRelease) ? OrdLimit : 0;
        share_step(init_queue);

        if (flag_at < 0 && gang_starve[0][EdgeFourSlot]) flag_at = step;
        if (four_at < 0 && four_lsu_entry(EdgeFourSlot)) four_at = step;
        if (flag_at >= 0 && four_at < 0 && pair_lsu_entry(0)) begin
          pairs_after++;
          if (step == flag_at) at_flag = 1;
          if (step == flag_at + 1) after_flag = 1;
        end

        done = finished[four_lead];
        for (int n = 0; n < EdgePairs; n++) done &= finished[wid(0, EdgePairFirst + n)];
        if (done) break;
      end

      $display("turns after the flag, run %0d: gang of four flagged at %0d, store at %0d, %0d pair stores between",
               run, flag_at, four_at, pairs_after);
      check("turns after the flag: the gang of four starved before the release",
            flag_at >= 0 && flag_at < EdgeRelease && four_at >= EdgeRelease);
      check("turns after the flag: at most two pair stores in the half after the gang's flag",
            pairs_after <= 2);
      check("turns after the flag: the gang of four and every pair finished", done);
      if (at_flag && after_flag) pair_edge = 1;
    end
    check("turns after the flag: pair stores entered in the cycle of the gang's flag and the next",
          pair_edge);

    // A pair starves behind two gangs of four
    for (int run = 0; run < EdgeOpenRuns; run++) begin
      warp_t four_lead[2];
      warp_t pair_lead = wid(0, EdgeHeldSlot);
      int ready_since = -1;
      int release_at = -1;
      int flag_at = -1;
      int pair_at = -1;
      int fours_after = 0;

      // The pair is set up at its placement
      finished[pair_lead] = 0;

      foreach (four_lead[k]) begin
        four_lead[k] = wid(0, EdgeLeadSlot + k);
        setup_share_warp(four_lead[k], GangFour, EdgeCta);
        for (int i = 0; i < EdgeFourStores; i++) code[four_lead[k]][i] = store_word();
        for (int s = 0; s < Slices; s++) init_queue.push_back(wid(s, EdgeLeadSlot + k));
      end

      for (int step = 0; step < EdgeSteps; step++) begin
        if (step == EdgeHeldAt) begin
          setup_share_warp(pair_lead, GangTwo, EdgeCta);
          code[pair_lead][0] = store_word();
          init_queue.push_back(wid(0, EdgeHeldSlot));
          init_queue.push_back(wid(1, EdgeHeldSlot));
        end
        foreach (share_forced[s]) share_forced[s] = 0;
        share_forced[3] = (release_at < 0 || step < release_at) ? OrdLimit : 0;
        share_step(init_queue);

        // Slice 3 opens a little before the pair's flag, at an offset per run
        if (ready_since < 0 && gang_ready[0][EdgeHeldSlot]) begin
          ready_since = step;
          release_at  = step + StarveCycles - run;
        end
        if (flag_at < 0 && gang_starve[0][EdgeHeldSlot]) flag_at = step;
        if (pair_at < 0 && pair_lsu_entry(0, EdgeHeldSlot)) pair_at = step;
        if (flag_at >= 0 && pair_at < 0 && four_lsu_entry()) begin
          fours_after++;
          if (step == flag_at) four_edge = 1;
        end

        done = finished[pair_lead] && finished[four_lead[0]] && finished[four_lead[1]];
        if (done) break;
      end

      $display("turns after the flag, run %0d: pair flagged at %0d, slice 3 open at %0d, pair store at %0d after %0d stores of gangs of four",
               run, flag_at, release_at, pair_at, fours_after);
      check("turns after the flag: the pair starved", flag_at >= 0 && pair_at >= flag_at);
      check("turns after the flag: at most two stores of gangs of four after the pair's flag",
            fours_after <= 2);
      check("turns after the flag: both gangs of four and the pair finished", done);
    end
    check("turns after the flag: a store of a gang of four entered in the cycle of the pair's flag",
          four_edge);
    lsu_model = 0;
    group_grants = 0;
    end_case();
  endtask

  // ---------------------------------------------------------------------------
  // The take around a kill and the kinds of gang
  // ---------------------------------------------------------------------------

  // A warp whose program is one move, fetched alone at its second word, so
  // its group loads exactly once
  task automatic setup_one_move(warp_t lead, gang_e gw, cta_t cta);
    setup_share_warp(lead, gw, cta);
    ctx_pc[lead] = base[lead] + 8;
    next_index[lead] = 1;
    code[lead][1] = make(OpMovi, 0, 8, 0, 0, 0, 1);
  endtask

  task automatic stop_after_fetch(warp_t leads[$]);
    foreach (leads[k]) if (fetch_sent[leads[k]]) fetch_stopped[leads[k]] = 1;
  endtask

  function automatic bit staged(int s, int slot, smask_t group);
    return stage[s].valid && int'(stage[s].slot) == slot && stage[s].group == group;
  endfunction

  // Case 104 of the design review. A pair of slices 0 and 1 waits in the
  // issue stages because slice 1 has no free collector, and a lone warp of
  // each slice is ready behind it. The pair's CTA is killed in cycle K. By
  // the rule neither slice takes in K, because both stages hold the pair and
  // go is low, and both take in K + 1, when the kill has emptied the stages.
  localparam int KillStagePair = 14;
  localparam int KillStageLone = 15;
  localparam cta_t KillStageCta = 4'd0;
  localparam cta_t KillStageOtherCta = 4'd7;
  localparam int KillStageWait = 40;

  task automatic directed_kill_in_stage();
    warp_t init_queue[$];
    warp_t mine[$];
    warp_t pair_lead;
    warp_t lone[2];
    int waited;
    bit pair_issued;

    begin_case("kill_in_stage");
    check("kill in stage: no warp of an earlier case ready", ready == '0 && gang_ready == '0);
    pair_lead = wid(0, KillStagePair);
    setup_one_move(pair_lead, GangTwo, KillStageCta);
    init_queue.push_back(wid(0, KillStagePair));
    init_queue.push_back(wid(1, KillStagePair));
    mine.push_back(pair_lead);

    lsu_model = 0;
    foreach (share_forced[s]) share_forced[s] = 0;
    share_blocked = 1;
    watchdog_limit = 16'd0;
    backlog = 1'b0;
    quiesce = 1'b0;
    pair_issued = 0;

    // The pair enters both stages and waits for slice 1's collectors
    waited = 0;
    while (!(staged(0, KillStagePair, 4'b0011) && staged(1, KillStagePair, 4'b0011)) &&
           waited < KillStageWait) begin
      share_step(init_queue);
      stop_after_fetch(mine);
      waited++;
    end
    check("kill in stage: the pair waits in the stages of slices 0 and 1",
          staged(0, KillStagePair, 4'b0011) && staged(1, KillStagePair, 4'b0011));

    // The lone warps become ready behind it. They are set up only now, so
    // the fetch model does not fetch for their slots before the placement.
    foreach (lone[k]) begin
      lone[k] = wid(k, KillStageLone);
      setup_one_move(lone[k], GangOne, KillStageOtherCta);
      mine.push_back(lone[k]);
      init_queue.push_back(lone[k]);
    end
    waited = 0;
    while (!(ready[0][KillStageLone] && ready[1][KillStageLone]) && waited < KillStageWait) begin
      share_step(init_queue);
      stop_after_fetch(mine);
      waited++;
    end
    check("kill in stage: both lone warps ready behind the pair",
          ready[0][KillStageLone] && ready[1][KillStageLone]);
    check("kill in stage: the pair still waits",
          staged(0, KillStagePair, 4'b0011) && staged(1, KillStagePair, 4'b0011));

    // Announced in this cycle, the kill takes effect in the next (K)
    killed[wid(0, KillStagePair)] = 1;
    killed[wid(1, KillStagePair)] = 1;
    share_step(init_queue, KillStageCta);
    share_step(init_queue);
    check("kill in stage: the kill cycle finds the pair in both stages",
          staged(0, KillStagePair, 4'b0011) && staged(1, KillStagePair, 4'b0011) &&
          kill_slots[0][KillStagePair] && kill_slots[1][KillStagePair]);
    check($sformatf("kill in stage: neither slice takes in the kill cycle (take %b)", take),
          !take[0] && !take[1]);

    share_step(init_queue);
    check("kill in stage: both stages empty after the kill cycle",
          !stage[0].valid && !stage[1].valid);
    check($sformatf("kill in stage: both slices take in the cycle after the kill (take %b)", take),
          take[0] && take[1]);

    share_step(init_queue);
    check("kill in stage: both lone warps taken in the cycle after the kill",
          staged(0, KillStageLone, 4'b0001) && staged(1, KillStageLone, 4'b0010));

    // Slice 1 gets its collectors back
    share_blocked = -1;
    for (int n = 0; n < KillStageWait; n++) begin
      share_step(init_queue);
      for (int s = 0; s < 2; s++) pair_issued |= issue[s].valid && issue[s].slot == KillStagePair;
    end
    check("kill in stage: the killed pair never issued",
          !pair_issued && next_index[pair_lead] == 1);
    foreach (lone[k]) begin
      check($sformatf("kill in stage: lone warp %0d issued its move", lone[k]),
            next_index[lone[k]] == 2);
    end
    end_case();
  endtask

  // Case 103 of the design review. When both kinds of gang have a candidate
  // after the take, the kind that the alternation flag prefers loads and the
  // flag then prefers the other kind. The flag does not move in any other
  // cycle. Its value after the earlier cases is unknown, so we set it first
  // with a gang of four and two pairs of slices 0 and 1 that wait under
  // quiesce together. Whichever kind the flag prefers when quiesce ends, the
  // three load in three cycles, the four first or second, and the flag
  // prefers pairs after the last pair.
  //
  // Then slice 2 holds a lone move in its stage with no free collector while
  // a gang of four (slot 3) and pairs of slices 0 and 1 (slots 5 and 6) wait
  // under quiesce. Quiesce ends in cycle R, and slice 2 frees a collector in
  // R + 1. In R the four is no candidate, so pair 5 loads alone and the flag
  // stays. In R + 1 both kinds have a candidate and the flag prefers pairs,
  // so pair 6 loads, and the four loads in R + 2. The pair round robin
  // starts after the last primer pair (slot 10 or 11), so slot 5 comes
  // before slot 6.
  localparam int KindsFour = 3;
  localparam int KindsPairs[2] = '{5, 6};
  localparam int KindsPrimeFour = 12;
  localparam int KindsPrimePairs[2] = '{10, 11};
  localparam int KindsHeld = 7;
  localparam cta_t KindsCta = 4'd7;
  localparam int KindsWait = 40;
  localparam int KindsWatch = 8;

  typedef struct {
    int step;
    int slot;
    bit four;
  } kind_load_t;

  function automatic string kind_name(bit four);
    string name;
    name = four ? "gang of four" : "pair";
    return name;
  endfunction

  // Gang loads of this step, seen at slice 0, which every gang here contains
  task automatic record_gang_loads(ref kind_load_t loads[$], input int step);
    if (!take[0] || !gang[0].valid) return;
    loads.push_back('{step: step, slot: int'(gang[0].slot), four: gang[0].group == 4'hf});
  endtask

  task automatic wait_gangs_ready(ref warp_t init_queue[$], input warp_t mine[$],
                                  input int slots[$], input string what);
    bit all_ready;
    int waited;
    waited = 0;
    all_ready = 0;
    while (!all_ready && waited < KindsWait) begin
      share_step(init_queue);
      stop_after_fetch(mine);
      all_ready = init_queue.size() == 0;
      foreach (slots[k]) all_ready &= gang_ready[0][slots[k]];
      waited++;
    end
    check($sformatf("%s: every gang ready under quiesce after %0d cycles", what, waited),
          all_ready);
    share_step(init_queue);
    stop_after_fetch(mine);
  endtask

  // A gang of four and two pairs of moves, queued for placement
  task automatic setup_kinds(ref warp_t init_queue[$], ref warp_t mine[$], ref int slots[$],
                             input int four, input int pairs[2]);
    setup_one_move(wid(0, four), GangFour, KindsCta);
    mine.push_back(wid(0, four));
    slots.push_back(four);
    for (int s = 0; s < Slices; s++) init_queue.push_back(wid(s, four));
    foreach (pairs[k]) begin
      setup_one_move(wid(0, pairs[k]), GangTwo, KindsCta);
      mine.push_back(wid(0, pairs[k]));
      slots.push_back(pairs[k]);
      init_queue.push_back(wid(0, pairs[k]));
      init_queue.push_back(wid(1, pairs[k]));
    end
  endtask

  task automatic directed_kind_alternation();
    warp_t init_queue[$];
    warp_t mine[$];
    int slots[$];
    kind_load_t loads[$];
    warp_t held;
    int waited;
    int release_at;

    begin_case("kind_alternation");
    check("kind alternation: no warp of an earlier case ready", ready == '0 && gang_ready == '0);
    lsu_model = 0;
    foreach (share_forced[s]) share_forced[s] = 0;
    share_blocked = -1;
    watchdog_limit = 16'd0;
    backlog = 1'b0;

    // Primers
    quiesce = 1'b1;
    setup_kinds(init_queue, mine, slots, KindsPrimeFour, KindsPrimePairs);
    wait_gangs_ready(init_queue, mine, slots, "kind alternation primers");
    release_at = cycle + 1;
    for (int n = 0; n < KindsWatch; n++) begin
      share_step(init_queue, -1, 0);
      record_gang_loads(loads, cycle - release_at);
    end
    foreach (loads[k]) begin
      $display("kind alternation: primer load %0d at %0d, %s at slot %0d", k, loads[k].step,
               kind_name(loads[k].four), loads[k].slot);
    end
    check("kind alternation: the primers load in three cycles from the end of quiesce",
          loads.size() == 3 && loads[0].step == 0 && loads[1].step == 1 && loads[2].step == 2);
    if (loads.size() == 3) begin
      check("kind alternation: the primer four loads first or second, and a pair last",
            (loads[0].four ^ loads[1].four) && !loads[2].four);
      check("kind alternation: the primer loads are the three primers",
            (loads[0].four ? loads[0].slot : loads[1].slot) == KindsPrimeFour &&
            !loads[2].four && loads[2].slot inside {KindsPrimePairs[0], KindsPrimePairs[1]});
    end

    // Slice 2 held by a lone move in its stage
    share_blocked = 2;
    held = wid(2, KindsHeld);
    setup_one_move(held, GangOne, KindsCta);
    mine.push_back(held);
    init_queue.push_back(held);
    waited = 0;
    while (!staged(2, KindsHeld, 4'b0100) && waited < KindsWait) begin
      share_step(init_queue);
      stop_after_fetch(mine);
      waited++;
    end
    check("kind alternation: slice 2 holds its lone move in the stage",
          staged(2, KindsHeld, 4'b0100));

    // The gang of four and the pairs wait under quiesce
    quiesce = 1'b1;
    slots.delete();
    setup_kinds(init_queue, mine, slots, KindsFour, KindsPairs);
    wait_gangs_ready(init_queue, mine, slots, "kind alternation");
    check("kind alternation: slice 2 still holds its move and no slice is stalled",
          staged(2, KindsHeld, 4'b0100) && stalled == '0);

    // R: quiesce ends with slice 2 held
    loads.delete();
    release_at = cycle + 1;
    share_step(init_queue, -1, 0);
    check($sformatf("kind alternation: every slice but slice 2 takes in R (take %b)", take),
          take == 4'b1011);
    record_gang_loads(loads, cycle - release_at);

    // R + 1: slice 2 has a free collector again
    share_blocked = -1;
    share_step(init_queue);
    check($sformatf("kind alternation: every slice takes in R + 1 (take %b)", take),
          take == 4'b1111);
    record_gang_loads(loads, cycle - release_at);
    for (int n = 2; n < KindsWatch; n++) begin
      share_step(init_queue);
      record_gang_loads(loads, cycle - release_at);
    end

    foreach (loads[k]) begin
      $display("kind alternation: load %0d at R + %0d, %s at slot %0d", k, loads[k].step,
               kind_name(loads[k].four), loads[k].slot);
    end
    check("kind alternation: three gang loads after quiesce", loads.size() == 3);
    if (loads.size() == 3) begin
      check("kind alternation: pair 5 loads alone in R",
            loads[0].step == 0 && !loads[0].four && loads[0].slot == KindsPairs[0]);
      check("kind alternation: pair 6 goes ahead of the four in R + 1",
            loads[1].step == 1 && !loads[1].four && loads[1].slot == KindsPairs[1]);
      check("kind alternation: the gang of four loads in R + 2",
            loads[2].step == 2 && loads[2].four && loads[2].slot == KindsFour);
    end
    for (int n = 0; n < KindsWait; n++) share_step(init_queue);
    foreach (KindsPairs[k]) begin
      check($sformatf("kind alternation: pair %0d issued its move", KindsPairs[k]),
            next_index[wid(0, KindsPairs[k])] == 2);
    end
    check("kind alternation: the gang of four issued its move", next_index[wid(0, KindsFour)] == 2);
    check("kind alternation: slice 2's move issued", next_index[held] == 2);
    end_case();
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  warp_t invalid_warp;
  warp_t kill_warp;
  int kill_seen_at = -1;

  initial begin
    warp_t init_list[$];
    void'($urandom(32'd777));
    read_known_failing();
    decode_inputs_at_rest();
    coll_free = '0;
    quiesce = 1'b0;
    watchdog_limit = 16'd0;
    for (int w = 0; w < MaxWarps; w++) begin
      role[w] = RoleNone;
      width[w] = GangOne;
      leader_of[w] = warp_t'(w);
      fetch_sent[w] = 0;
      fetch_stopped[w] = 0;
      stop_active[w] = 0;
      stop_pc_of[w] = '0;
      sent_pc[w] = '0;
      resume_at[w] = 0;
      finished[w] = 0;
      halted[w] = 0;
      killed[w] = 0;
      mem_blocked[w] = 0;
      for (int r = 0; r < NumRegs; r++) pending_write[w][r] = 0;
    end
    foreach (coll[s, c]) coll[s][c].busy = 0;
    foreach (lanes_issued[s]) begin
      lanes_issued[s] = 0;
      perf_issues[s]  = 0;
      perf_lanes[s]   = 0;
    end

    // Lone warps, one gang of four and two gangs of two
    for (int s = 0; s < Slices; s++) begin
      for (int t = 0; t < 3; t++) add_warp(wid(s, t), RoleLone, GangOne, wid(s, t), 4'd1);
    end
    for (int s = 0; s < Slices; s++) begin
      add_warp(wid(s, 4), (s == 0) ? RoleLeader : RoleMember, GangFour, wid(0, 4), 4'd1);
    end
    for (int s = 0; s < Slices; s++) begin
      add_warp(wid(s, 5), (s % 2 == 0) ? RoleLeader : RoleMember, GangTwo, wid(s & 2, 5), 4'd1);
    end
    invalid_warp = wid(1, 3);
    add_warp(invalid_warp, RoleLone, GangOne, invalid_warp, 4'd1);
    code[invalid_warp][InvalidAt] = make(InvalidOpcode, 0, 1, 2, 3, 4, 0);
    gang_fault_warp = wid(2, 5);
    code[gang_fault_warp][GangInvalidAt] = make(InvalidOpcode, 0, 1, 2, 3, 4, 0);
    fill_fault_warp = wid(3, 3);
    add_warp(fill_fault_warp, RoleLone, GangOne, fill_fault_warp, 4'd1);
    for (int s = 0; s < Slices; s++) begin
      stop_active[wid(s, 1)] = 1;
      stop_pc_of[wid(s, 1)]  = base[wid(s, 1)] + 8 * (9 + 4 * s);
    end
    lsu_fault_warp = wid(0, 7);
    add_warp(lsu_fault_warp, RoleLone, GangOne, lsu_fault_warp, 4'd1);
    for (int i = LsuFaultAt; i < ProgramLength - 1; i++) begin
      if (i % 4 == 0) code[lsu_fault_warp][i] = make(OpLdg, 0, 5, 2, 0, 0, 32'h40);
      else if (is_mem(code[lsu_fault_warp][i]))
        code[lsu_fault_warp][i] = make(OpAdd, 0, 1, 1, 2, 0, 0);
    end

    // CTA 3 issues independent moves, so it is ready in most cycles when it is
    // killed. Slice 3 is left out to keep its watchdog count.
    for (int s = 0; s < 3; s++) begin
      add_warp(wid(s, 8), RoleLone, GangOne, wid(s, 8), 4'd3);
      for (int i = 0; i < ProgramLength - 1; i++)
      code[wid(s, 8)][i] = make(OpMovi, 0, i % 8, 0, 0, 0, i);
    end
    for (int s = 0; s < 2; s++) begin
      add_warp(wid(s, 9), (s == 0) ? RoleLeader : RoleMember, GangTwo, wid(0, 9), 4'd3);
      for (int i = 0; i < ProgramLength - 1; i++)
      code[wid(s, 9)][i] = make(OpMovi, 0, i % 8, 0, 0, 0, i);
    end

    // A load that passes its check but never writes back, as with precise mode
    // off, leaves a pending bit after the next load faults and halts the warp.
    // Only the free of the CTA clears it, and the halted warp must not show
    // busy for it meanwhile.
    // It is placed after the watchdog window and draws no random numbers in its
    // setup, so the other warps keep their random streams up to the window.
    stuck_warp = wid(1, 7);
    role[stuck_warp] = RoleLone;
    width[stuck_warp] = GangOne;
    leader_of[stuck_warp] = stuck_warp;
    cta_of[stuck_warp] = 4'd4;
    base[stuck_warp] = 32'h0010_0000 + 32'h1000 * int'(stuck_warp);
    ctx_pc[stuck_warp] = base[stuck_warp];
    next_index[stuck_warp] = 0;
    for (int i = 0; i < ProgramLength - 1; i++)
    code[stuck_warp][i] = make(OpMovi, 0, 1, 0, 0, 0, i);
    code[stuck_warp][ProgramLength-1] = make(OpExit, 0, 0, 0, 0, 0, 0);
    code[stuck_warp][5] = make(OpLdg, 0, 3, 1, 0, 0, 32'h40);
    code[stuck_warp][7] = make(OpLdg, 0, 4, 1, 0, 0, 32'h40);

    // A warp placed into CTA 3 in its kill cycle must never issue
    zombie_warp = wid(2, 10);
    role[zombie_warp] = RoleLone;
    width[zombie_warp] = GangOne;
    leader_of[zombie_warp] = zombie_warp;
    cta_of[zombie_warp] = 4'd3;
    base[zombie_warp] = 32'h0010_0000 + 32'h1000 * int'(zombie_warp);
    ctx_pc[zombie_warp] = base[zombie_warp];
    for (int i = 0; i < ProgramLength; i++)
    code[zombie_warp][i] = make(OpMovi, 0, i % 8, 0, 0, 0, i);

    kill_warp = wid(2, 6);
    add_warp(kill_warp, RoleLone, GangOne, kill_warp, 4'd2);
    for (int i = 0; i < ProgramLength - 1; i++) begin
      code[kill_warp][i] = make(OpAdd, 0, 1, 1, 2, 0, 0);
    end
    for (int w = 0; w < MaxWarps; w++) begin
      if (role[w] != RoleNone && w != zombie_warp && w != stuck_warp)
        init_list.push_back(warp_t'(w));
    end

    repeat (3) @(negedge clk);
    rst_ni = 1'b1;

    for (cycle = 0; cycle < RunCycles; cycle++) begin
      @(negedge clk);

      // Registered outputs of this cycle
      take_advance();
      if (fault.valid && fault.rec.warp == fill_fault_warp) begin
        faults_seen++;
        check("fill fault record",
              fault.rec.cls == ErrAxiFill && fault.rec.pc == pc_t'(fault_pc) &&
              fault.rec.resp == AxiSlverr && fault.group == 4'b1000 && fault.cta == 4'd1);
        check("fill fault after every earlier instruction",
              base[fill_fault_warp] + 8 * next_index[fill_fault_warp] == pc_t'(fault_pc));
        halted[fill_fault_warp] = 1;
      end else if (fault.valid && fault.rec.warp == gang_fault_warp) begin
        faults_seen++;
        check("gang fault record",
              fault.rec.cls == ErrInvalidOp && fault.group == 4'b1100 &&
              fault.slot == 5'd5 && fault.rec.pc == base[gang_fault_warp] + 8 * GangInvalidAt);
        check("gang fault after every earlier instruction",
              next_index[gang_fault_warp] == GangInvalidAt);
        halted[gang_fault_warp] = 1;
      end else if (fault.valid) begin
        faults_seen++;
        check("fault names the invalid instruction",
              fault.rec.warp == invalid_warp &&
              fault.rec.cls == ErrInvalidOp && fault.rec.pc == base[invalid_warp] + 8 * InvalidAt &&
              fault.group == 4'b0010 && fault.cta == 4'd1 && fault.slot == invalid_warp[4:0]);
        check("fault after every earlier instruction", next_index[invalid_warp] == InvalidAt);
        halted[invalid_warp] = 1;
      end
      for (int s = 0; s < Slices; s++) begin
        if (err[s].valid) begin
          watchdog_records++;
          check("watchdog record",
                err[s].rec.cls == ErrWatchdog && err[s].irq &&
                cycle >= WatchFrom + 100 && cycle <= WatchTo + 2);
        end
        perf_issues[s] += perf[s].issue;
        perf_lanes[s] += perf[s].lanes;
      end

      // Inputs for this cycle
      model_step();
      warp_init = '0;
      if (init_list.size() > 0) begin
        warp_t w;
        w = init_list.pop_front();
        warp_init.valid = 1'b1;
        warp_init.warp = w;
        warp_init.cta = cta_of[w];
        warp_init.pc = ctx_pc[w];
      end
      kill = '0;
      kill_next = '0;
      // Decode sees each kill a cycle ahead, as gsc_cta announces it
      if (cycle + 1 == KillCycle) kill_next = '{valid: 1'b1, cta: 4'd2};
      if (cycle + 1 == SecondKillCycle) kill_next = '{valid: 1'b1, cta: 4'd3};
      if (cycle == KillCycle) begin
        kill = '{valid: 1'b1, cta: 4'd2};
        killed[kill_warp] = 1;
        kill_seen_at = cycle;
      end
      if (cycle == WatchTo + 50) begin
        warp_init.valid = 1'b1;
        warp_init.warp = stuck_warp;
        warp_init.cta = 4'd4;
        warp_init.pc = ctx_pc[stuck_warp];
      end
      if (cycle == SecondKillCycle) begin
        kill = '{valid: 1'b1, cta: 4'd3};
        for (int s = 0; s < 3; s++) killed[wid(s, 8)] = 1;
        for (int s = 0; s < 2; s++) killed[wid(s, 9)] = 1;
        warp_init.valid = 1'b1;
        warp_init.warp = zombie_warp;
        warp_init.cta = 4'd3;
        warp_init.pc = ctx_pc[zombie_warp];
        killed[zombie_warp] = 1;
      end
      // The dead bits rise with the kills, as from gsc_cta
      cta_dead[2] = cycle >= KillCycle;
      cta_dead[3] = cycle >= SecondKillCycle;

      cta_freed   = '0;
      if (cycle == FreeCycle) begin
        check("stuck warp keeps its first load pending until its CTA is freed",
              dut.sb_q[stuck_warp][3]);
        check("halted stuck warp not busy for its stale pending bit", !warp_busy[stuck_warp]);
        check("stuck warp halted at its second load",
              stuck_index == 5 && next_index[stuck_warp] == 8 && halted[stuck_warp]);
        cta_freed = '{valid: 1'b1, cta: 4'd4};
      end

      // The LSU reports the fault instead of the address check
      lsu_fault = '0;
      if (cycle == lsu_fault_due) begin
        lsu_fault.valid = 1'b1;
        lsu_fault.slot = lsu_fault_warp[4:0];
        lsu_fault.group = smask_t'(1 << lsu_fault_warp[6:5]);
        lsu_fault.cta = 4'd1;
        lsu_fault.rec.cls = ErrAxiRead;
        lsu_fault.rec.warp = lsu_fault_warp;
        halted[lsu_fault_warp] = 1;
        faults_seen++;
      end else if (cycle == stuck_fault_due) begin
        lsu_fault.valid = 1'b1;
        lsu_fault.slot = stuck_warp[4:0];
        lsu_fault.group = smask_t'(1 << stuck_warp[6:5]);
        lsu_fault.cta = 4'd4;
        lsu_fault.rec.cls = ErrAxiRead;
        halted[stuck_warp] = 1;
      end
      if (init_list.size() == 0 && cycle > 30) drive_fetch();
      else begin
        fetch = '0;
        fetch_odd = '0;
      end

      // Watchdog window: slice 3 gets no collector
      watchdog_limit = 16'd150;
      stall_slice = (cycle >= WatchFrom && cycle < WatchTo) ? 3 : -1;
      for (int s = 0; s < Slices; s++) begin
        int free;
        free = 0;
        for (int c = 0; c < Collectors; c++) free += !coll[s][c].busy;
        coll_free[s] = free > 0 && $urandom_range(0, 9) < 8 && s != stall_slice;
      end

      #1;
      take_issues();
      if (kill_seen_at >= 0 && cycle > kill_seen_at + 2) begin
        check("no issue for a killed CTA", !(issue[2].valid && issue[2].slot == kill_warp[4:0]));
      end
    end

    // Every program ran to its exit, and nothing is left busy
    for (int w = 0; w < MaxWarps; w++) begin
      if (role[w] == RoleLone || role[w] == RoleLeader) begin
        if (w == invalid_warp)
          check("halted warp stopped at the fault", next_index[w] == InvalidAt);
        else if (w == gang_fault_warp)
          check("halted gang stopped at the fault", next_index[w] == GangInvalidAt);
        else if (w == fill_fault_warp)
          check("fill fault warp stopped", base[w] + 8 * next_index[w] == pc_t'(fault_pc));
        else if (w == lsu_fault_warp)
          check("LSU fault warp stopped after the load", next_index[w] == lsu_fault_index + 1);
        else if (w == zombie_warp)
          check("warp placed into a dead CTA never issued", next_index[w] == 0);
        else if (!killed[w] && w != stuck_warp)
          check($sformatf("warp %0d finished", w), finished[w]);
      end
      if (role[w] != RoleNone) begin
        check($sformatf("warp %0d idle at the end", w), !warp_busy[w]);
      end
    end
    check("four fault records", faults_seen == 4);
    check("LSU fault on a load with a destination",
          lsu_fault_index >= LsuFaultAt && lsu_fault_rd >= 0);
    check("kill of CTA 3 while it was running", next_index[wid(0, 8)] > 4 && next_index[wid(0, 8
          )] < ProgramLength - 1);
    check("stop PCs reached", stops_hit >= 4 && empty_stops >= 1);
    check("watchdog records", watchdog_records >= 1 && watchdog_records <= 6);
    check("gangs issued", gang_issues > 100);
    for (int s = 0; s < Slices; s++) begin
      check("perf lanes match issues", perf_lanes[s] == lanes_issued[s]);
    end
    directed_ordered_limit();
    directed_perf_events();
    directed_gang_claim();
    directed_quiesce_turns();
    directed_lone_claimant_killed();
    directed_four_beside_pairs();
    directed_stalled_slice();
    directed_turn_without_claim("turn_without_claim", TurnBlock, 0);
    directed_turn_without_claim("turn_counts_as_claim", TurnCountBlock, 1);
    directed_fours_and_pairs_turns();
    directed_claim_counts();
    directed_turns_after_the_flag();
    directed_lone_at_leader();
    directed_kill_in_stage();
    directed_kind_alternation();
    foreach (known_cases[name]) begin
      check($sformatf("known failure %s is a case of tb_issue", name), cases_run.exists(name));
    end
    $display("issued %0d gang issues %0d watchdog records %0d", issued_count, gang_issues,
             watchdog_records);
    $display("%0d passed, %0d failed, %0d known failures", passed, failed, known_failed);
    if (failed != 0) $fatal(1, "issue test failed");
    $finish(0);
  end

endmodule
