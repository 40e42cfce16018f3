// Collector, bank arbiter and register-file testbench against a shadow register model
module tb_collector;

  import gsc_pkg::*;
  import gsc_rf_pkg::*;
  import gsc_tb_secded_pkg::*;

  localparam gsc_cfg_t Cfg = GscFullCfg;
  localparam int Slice = 0;
  localparam int NumWarps = 12;
  localparam int TrafficWarps = 8;
  localparam int RowsPerWarp = 16;
  localparam int RandomCycles = 12000;
  localparam int StreamCycles = 6000;
  localparam int FillCycles = 3000;
  localparam int IntLat = 3;
  localparam int FmaLat = 4;
  localparam int SfuLat = 9;
  localparam int SfuOccupancy = 4;
  localparam int Wheel = 16;
  localparam int StallLimitPercent = 5;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  issue_t issue;
  logic coll_free;
  coll_src_t [7:0] coll_src;
  warp_init_t warp_init;
  cta_info_t [MaxCtas-1:0] cta_info;
  kill_t kill;
  cta_vec_t cta_dead;
  slot_vec_t coll_busy_slots;
  slot_vec_t rf_busy_slots;
  logic [3:0] ord_held;
  ord_req_t ord_req;
  ord_gnt_t ord_gnt;
  ord_lane_t ord_lane;
  ex_req_t int_req;
  ex_req_t fma_req;
  ex_req_t sfu_req;
  logic sfu_ready;
  collector_err_t err;
  logic [MaxCtas-1:0] kill_req;
  logic coll_busy;

  rf_cmd_t [NumBanks-1:0] rf_cmd;
  row_t [MaxSlots-1:0] row_base;
  code_row_t [NumBanks-1:0] rd_data;
  logic [NumBanks-1:0][WqCountBits-1:0] wq_count;
  logic [NumBanks-1:0] wq_head_partial;
  logic [NumBanks-1:0] wq_credit;

  wb_t int_wb;
  wb_t fma_wb;
  wb_t sfu_wb;
  wb_t lsu_wb;
  logic lsu_ready;
  rf_clear_t rf_clear;
  logic rf_clear_done;
  sb_clear_t [NumBanks-1:0] sb_clear;
  wb_t [NumBanks-1:0] wr_obs;

  always #5 clk = ~clk;

  // Dead CTA slots, as the CTA unit keeps them: set by the kill, cleared
  // when a warp of the slot is placed again
  always @(posedge clk) begin
    if (!rst_ni) begin
      cta_dead <= #1 '0;
    end else begin
      if (warp_init.valid) cta_dead[warp_init.cta] <= #1 1'b0;
      if (kill.valid) cta_dead[kill.cta] <= #1 1'b1;
    end
  end

  // The CTA unit raises a dead bit in the cycle of its kill, which the
  // collectors' registered dead bits rely on
  cta_vec_t coll_dead;

  always_comb begin
    coll_dead = cta_dead;
    if (kill.valid) coll_dead[kill.cta] = 1'b1;
  end

  gsc_collector #(
      .Cfg  (Cfg),
      .Slice(Slice)
  ) u_coll (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .issue_i          (issue),
      .coll_free_o      (coll_free),
      .coll_src_o       (coll_src),
      .warp_init_i      (warp_init),
      .cta_info_i       (cta_info),
      .kill_i           (kill),
      .cta_dead_i       (coll_dead),
      .busy_slots_o     (coll_busy_slots),
      .ord_held_o       (ord_held),
      .ord_req_o        (ord_req),
      .ord_gnt_i        (ord_gnt),
      .ord_lane_o       (ord_lane),
      .int_o            (int_req),
      .fma_o            (fma_req),
      .sfu_o            (sfu_req),
      .sfu_ready_i      (sfu_ready),
      .err_o            (err),
      .kill_req_o       (kill_req),
      .busy_o           (coll_busy),
      .rf_cmd_o         (rf_cmd),
      .row_base_o       (row_base),
      .rd_data_i        (rd_data),
      .wq_count_i       (wq_count),
      .wq_head_partial_i(wq_head_partial),
      .wq_credit_i      (wq_credit)
  );

  gsc_regfile #(
      .Cfg  (Cfg),
      .Slice(Slice)
  ) u_rf (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .int_wb_i         (int_wb),
      .fma_wb_i         (fma_wb),
      .sfu_wb_i         (sfu_wb),
      .lsu_wb_i         (lsu_wb),
      .lsu_wb_ready_o   (lsu_ready),
      .rf_clear_i       (rf_clear),
      .rf_clear_done_o  (rf_clear_done),
      .cta_dead_i       (cta_dead),
      .warp_init_i      (warp_init),
      .busy_slots_o     (rf_busy_slots),
      .sb_clear_o       (sb_clear),
      .wr_obs_o         (wr_obs),
      .rf_cmd_i         (rf_cmd),
      .row_base_i       (row_base),
      .rd_data_o        (rd_data),
      .wq_count_o       (wq_count),
      .wq_head_partial_o(wq_head_partial),
      .wq_credit_o      (wq_credit)
  );

  // ---------------------------------------------------------------------------
  // Result bookkeeping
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

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else if (case_known) begin
      known_failed++;
      case_failed++;
      if (case_failed <= 10) $display("KNOWN FAIL @%0d: %s", cycle, what);
    end else begin
      failed++;
      case_failed++;
      if (failed < 40) $display("FAIL @%0d: %s", cycle, what);
    end
  endfunction

  // Lines "unit-collector tb_collector CASE # reason" of the list given by
  // +known_failing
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
      if (words.size() < 2 || words[0] != "unit-collector" || words[1] != "tb_collector") continue;
      check(words.size() == 3, $sformatf(
            "known failure line of tb_collector names one case (%0d words)", words.size()));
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
  // SECDED reference and array access
  // ---------------------------------------------------------------------------

  function automatic code_row_t ram_row(int bank, int row);
    case (bank)
      0: return u_rf.g_bank[0].u_bank.u_ram.mem[row];
      1: return u_rf.g_bank[1].u_bank.u_ram.mem[row];
      2: return u_rf.g_bank[2].u_bank.u_ram.mem[row];
      default: return u_rf.g_bank[3].u_bank.u_ram.mem[row];
    endcase
  endfunction

  function automatic int queue_count(int bank);
    case (bank)
      0: return int'(u_rf.g_bank[0].u_queue.count);
      1: return int'(u_rf.g_bank[1].u_queue.count);
      2: return int'(u_rf.g_bank[2].u_queue.count);
      default: return int'(u_rf.g_bank[3].u_queue.count);
    endcase
  endfunction

  function automatic bit row_is_valid(int bank, int row);
    case (bank)
      0: return u_rf.g_bank[0].u_bank.row_valid[row];
      1: return u_rf.g_bank[1].u_bank.row_valid[row];
      2: return u_rf.g_bank[2].u_bank.row_valid[row];
      default: return u_rf.g_bank[3].u_bank.row_valid[row];
    endcase
  endfunction

  task automatic flip_bit(int bank, int row, int bit_index);
    case (bank)
      0:
      u_rf.g_bank[0].u_bank.u_ram.mem[row][bit_index] = ~u_rf.g_bank[0].u_bank.u_ram.mem[row][bit_index];
      1:
      u_rf.g_bank[1].u_bank.u_ram.mem[row][bit_index] = ~u_rf.g_bank[1].u_bank.u_ram.mem[row][bit_index];
      2:
      u_rf.g_bank[2].u_bank.u_ram.mem[row][bit_index] = ~u_rf.g_bank[2].u_bank.u_ram.mem[row][bit_index];
      default:
      u_rf.g_bank[3].u_bank.u_ram.mem[row][bit_index] = ~u_rf.g_bank[3].u_bank.u_ram.mem[row][bit_index];
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Architectural model
  // ---------------------------------------------------------------------------

  lanes_t shadow[NumWarps][NumRegs];
  bit reg_pending[NumWarps][NumRegs];
  bit ord_inflight[NumWarps];
  bit warp_dead[NumWarps];
  int kill_cycle[NumWarps];
  int warp_cta[NumWarps];

  function automatic int bank_index(int slot, int register_index);
    return (slot + register_index) % NumBanks;
  endfunction

  function automatic int row_index(int slot, int register_index);
    return slot * RowsPerWarp + register_index / NumBanks;
  endfunction

  function automatic word_t special(int slot, int sreg, int lane);
    case (sreg)
      0: return word_t'((slot * Lanes + lane) % 1024);
      1: return cta_info[warp_cta[slot]].cta_id;
      2: return word_t'(cta_info[warp_cta[slot]].threads);
      default: return cta_info[warp_cta[slot]].param_addr;
    endcase
  endfunction

  function automatic word_t mix(op_e op, word_t a, word_t b, word_t c, int lane);
    case (op)
      OpMovi:  return b;
      OpS2r:   return a;
      default: return (a * 32'd3) + (b ^ {c[15:0], c[31:16]}) + word_t'(op) + word_t'(lane);
    endcase
  endfunction

  // Expected operands, keyed by slot and destination for the pipes and by
  // slot for the ordered path
  typedef struct {
    issue_t issue;
    lanes_t a;
    lanes_t b;
    lanes_t c;
    bit use_a;
    bit use_b;
    bit use_c;
    bit must_die;
  } expect_t;

  expect_t pipe_expect[int];
  expect_t ord_expect [int];

  function automatic int pipe_key(int slot, int rd);
    return slot * 64 + rd;
  endfunction

  // Writes expected at each bank, in queue order
  wb_t bank_expect[NumBanks][$];

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------

  wb_t int_wheel[Wheel];
  wb_t fma_wheel[Wheel];
  wb_t sfu_wheel[Wheel];
  int sfu_free_cycle = 0;

  typedef struct {
    wb_t wb;
    int  ready_cycle;
  } piece_t;
  piece_t lsu_pieces[$];

  typedef enum int {
    PhaseIdle,
    PhaseRandom,
    PhaseStream,
    PhaseFill,
    PhaseDirected
  } phase_e;
  phase_e phase = PhaseIdle;

  issue_t directed_queue[$];
  bit directed_die[$];
  int last_gnt_slot = -1;
  int last_gnt_cycle = -10;
  int pending_gnt_slot = -1;
  int withheld_slot = -1;
  int random_inject = 1;

  int count_issue = 0;
  int count_stall = 0;
  int count_offer = 0;
  int stream_issue = 0;
  int stream_stall = 0;
  int stream_cycles = 0;
  int count_dispatch = 0;
  int count_ordered = 0;
  int count_lsu = 0;
  int count_commit = 0;
  int count_partial = 0;
  int count_corrected = 0;
  int count_uncorrected = 0;
  int count_unconsumed = 0;
  int count_injected = 0;
  int count_kill_req = 0;
  int count_dropped = 0;
  int dead_landed = 0;
  cta_vec_t dead_at_write = '0;
  slot_vec_t held_prior = '0;
  slot_vec_t held_last = '0;
  slot_vec_t queued_last = '0;
  int ord_count_last = 0;
  int last_kill_seen = -100;
  bit ord_dead_last = 0;
  int last_progress = 0;
  int scrub_writes = 0;
  int fill_peak = 0;
  int fill_full = 0;
  int bank_idle[NumBanks];
  logic [MaxCtas-1:0] kill_seen = '0;
  err_evt_t record_log[$];
  int record_cycle[$];

  // The testbench keeps its own generator so that every call advances one
  // fixed-seed sequence
  class rng_c;
    longint unsigned state = 64'h2026_1220_c011_ec70;
    function word_t next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[47:16];
    endfunction
  endclass

  rng_c rng = new;

  function automatic word_t rand_word();
    return rng.next();
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand_word() % 32'(high - low + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Instruction generation
  // ---------------------------------------------------------------------------

  function automatic dec_t base_dec(op_e op, pipe_e pipe);
    dec_t dec = '0;
    dec.op   = op;
    dec.pipe = pipe;
    return dec;
  endfunction

  function automatic issue_t make_issue(int slot, dec_t dec, lmask_t mask);
    issue_t instr = '0;
    instr.valid = 1'b1;
    instr.slot = slot_t'(slot);
    instr.pc = pc_t'(rand_word());
    instr.mask = mask;
    instr.dec = dec;
    instr.group = smask_t'(1 << Slice);
    return instr;
  endfunction

  function automatic reg_t random_reg();
    return reg_t'(rand_range(0, 23));
  endfunction

  function automatic lmask_t random_mask();
    lmask_t mask;
    if (rand_range(0, 9) < 7) return '1;
    do mask = lmask_t'(rand_word()); while (mask == '0);
    return mask;
  endfunction

  function automatic issue_t random_issue(int slot);
    dec_t dec;
    int   kind = rand_range(0, 99);
    if (kind < 30) begin
      dec = base_dec(OpFfma, PipeFma);
      {dec.use_ra, dec.use_rb, dec.use_rc} = 3'b111;
    end else if (kind < 50) begin
      dec = base_dec(OpAdd, PipeInt);
      dec.use_ra = 1'b1;
      dec.imm_b = rand_range(0, 2) == 0;
      dec.use_rb = !dec.imm_b;
    end else if (kind < 55) begin
      dec = base_dec(OpMovi, PipeInt);
      dec.imm_b = 1'b1;
    end else if (kind < 60) begin
      dec = base_dec(OpS2r, PipeInt);
    end else if (kind < 70) begin
      dec = base_dec(OpRcp, PipeSfu);
      dec.use_ra = 1'b1;
    end else if (kind < 82) begin
      dec = base_dec(OpLdg, PipeMem);
      dec.use_ra = 1'b1;
    end else if (kind < 94) begin
      dec = base_dec(OpStg, PipeMem);
      {dec.use_ra, dec.use_rb} = 2'b11;
    end else begin
      dec = base_dec(OpBra, PipeCtrl);
      dec.use_ra = 1'b1;
    end
    dec.wr_rd = !(dec.op inside {OpStg, OpBra});
    dec.rd = random_reg();
    dec.ra = random_reg();
    dec.rb = (rand_range(0, 3) == 0) ? dec.ra : random_reg();
    dec.rc = (rand_range(0, 3) == 0) ? dec.rb : random_reg();
    dec.imm = (dec.op == OpS2r) ? 32'(rand_range(0, 3)) : rand_word();
    return make_issue(slot, dec, random_mask());
  endfunction

  // Three sources in three banks and the destination in the fourth
  function automatic issue_t stream_issue_for(int slot);
    dec_t dec = base_dec(OpFfma, PipeFma);
    int   group = rand_range(0, 7);
    {dec.use_ra, dec.use_rb, dec.use_rc, dec.wr_rd} = 4'b1111;
    dec.ra = reg_t'(4 * group);
    dec.rb = reg_t'(4 * group + 1);
    dec.rc = reg_t'(4 * group + 2);
    dec.rd = reg_t'(4 * rand_range(8, 15) + 3);
    dec.imm = rand_word();
    return make_issue(slot, dec, '1);
  endfunction

  // Traffic aimed at bank 0: readers of three bank-0 sources, and INT and FMA
  // writers into bank 0 whose sources sit in the other banks
  function automatic reg_t fill_reg(int slot, int bank, int index);
    return reg_t'(4 * index + (bank - slot % 4 + 4) % 4);
  endfunction

  function automatic issue_t fill_issue_for(int slot);
    dec_t dec;
    int kind = rand_range(0, 99);
    lmask_t mask = 8'h0f;
    if (kind < 25) begin
      int first = rand_range(0, 3);
      dec = base_dec(OpFfma, PipeFma);
      {dec.use_ra, dec.use_rb, dec.use_rc, dec.wr_rd} = 4'b1111;
      dec.ra = fill_reg(slot, 0, first);
      dec.rb = fill_reg(slot, 0, first + 1);
      dec.rc = fill_reg(slot, 0, first + 2);
      dec.rd = fill_reg(slot, 1, rand_range(0, 5));
      mask = '1;
    end else if (kind < 60) begin
      dec = base_dec(OpMovi, PipeInt);
      {dec.imm_b, dec.wr_rd} = 2'b11;
      dec.rd = fill_reg(slot, 0, rand_range(6, 15));
    end else begin
      dec = base_dec(OpFfma, PipeFma);
      {dec.use_ra, dec.use_rb, dec.use_rc, dec.wr_rd} = 4'b1111;
      dec.ra = fill_reg(slot, 1, rand_range(0, 5));
      dec.rb = fill_reg(slot, 2, rand_range(0, 5));
      dec.rc = fill_reg(slot, 3, rand_range(0, 5));
      dec.rd = fill_reg(slot, 0, rand_range(6, 15));
    end
    dec.imm = rand_word();
    return make_issue(slot, dec, mask);
  endfunction

  function automatic bit uses(issue_t instr, int index);
    case (index)
      0: return instr.dec.use_ra && instr.dec.op != OpS2r && instr.dec.op != OpMovi;
      1: return instr.dec.use_rb && !instr.dec.imm_b && instr.dec.op != OpMovi;
      default: return instr.dec.use_rc && instr.dec.op != OpMovi;
    endcase
  endfunction

  function automatic reg_t source_reg(issue_t instr, int index);
    case (index)
      0: return instr.dec.ra;
      1: return instr.dec.rb;
      default: return instr.dec.rc;
    endcase
  endfunction

  // The decode stage's scoreboard, with RAW and WAW on pending writes and WAR
  // on sources that a collector has not read yet
  function automatic bit hazard(issue_t instr, issue_t just_taken, bit taken_valid);
    int slot = instr.slot;
    for (int k = 0; k < 3; k++) begin
      if (uses(instr, k) && reg_pending[slot][source_reg(instr, k)]) return 1;
    end
    if (instr.dec.wr_rd) begin
      if (reg_pending[slot][instr.dec.rd]) return 1;
      for (int coll = 0; coll < 8; coll++) begin
        if (coll_src[coll].busy && coll_src[coll].slot == instr.slot) begin
          for (int k = 0; k < 3; k++) begin
            if (coll_src[coll].pending[k] && coll_src[coll].src[k] == instr.dec.rd) return 1;
          end
        end
      end
      if (taken_valid && just_taken.slot == instr.slot) begin
        for (int k = 0; k < 3; k++) begin
          if (uses(just_taken, k) && source_reg(just_taken, k) == instr.dec.rd) return 1;
        end
      end
    end
    if (instr.dec.pipe inside {PipeMem, PipeCtrl} && ord_inflight[slot]) return 1;
    if (taken_valid && just_taken.slot == instr.slot && just_taken.dec.pipe inside {PipeMem, PipeCtrl}
        && instr.dec.pipe inside {PipeMem, PipeCtrl})
      return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Observation
  // ---------------------------------------------------------------------------

  task automatic record_issue(issue_t instr, bit must_die);
    expect_t entry;
    int slot = instr.slot;
    entry.issue = instr;
    entry.must_die = must_die;
    entry.use_a = uses(instr, 0) || instr.dec.op == OpS2r;
    entry.use_b = uses(instr, 1) || instr.dec.imm_b || instr.dec.op == OpMovi;
    entry.use_c = uses(instr, 2);
    for (int lane = 0; lane < Lanes; lane++) begin
      entry.a[lane] = (instr.dec.op == OpS2r) ? special(slot, int'(instr.dec.imm[1:0]), lane) :
          shadow[slot][instr.dec.ra][lane];
      entry.b[lane] = (instr.dec.imm_b || instr.dec.op == OpMovi) ? instr.dec.imm
                    : shadow[slot][instr.dec.rb][lane];
      entry.c[lane] = shadow[slot][instr.dec.rc][lane];
    end
    if (instr.dec.pipe inside {PipeMem, PipeCtrl}) begin
      check(!ord_expect.exists(slot), "two ordered instructions of one warp");
      ord_expect[slot]   = entry;
      ord_inflight[slot] = 1;
    end else begin
      check(!pipe_expect.exists(pipe_key(slot, instr.dec.rd)), "two writers of one register");
      pipe_expect[pipe_key(slot, instr.dec.rd)] = entry;
    end
    if (instr.dec.wr_rd) reg_pending[slot][instr.dec.rd] = 1;
    count_issue++;
  endtask

  function automatic bit operands_match(expect_t entry, lmask_t mask, lanes_t a, lanes_t b,
                                        lanes_t c, bit check_c);
    for (int lane = 0; lane < Lanes; lane++) begin
      if (!mask[lane]) continue;
      if (entry.use_a && a[lane] !== entry.a[lane]) return 0;
      if (entry.use_b && b[lane] !== entry.b[lane]) return 0;
      if (check_c && entry.use_c && c[lane] !== entry.c[lane]) return 0;
    end
    return 1;
  endfunction

  task automatic observe_pipe(ex_req_t request, int latency, ref wb_t wheel[Wheel],
                              input string name);
    expect_t entry;
    wb_t wb;
    int key = pipe_key(request.slot, request.rd);
    if (!request.valid) return;
    count_dispatch++;
    last_progress = cycle;
    if (!pipe_expect.exists(key)) begin
      check(0, $sformatf(
            "%s dispatch of slot %0d r%0d with no issue", name, request.slot, request.rd));
      return;
    end
    entry = pipe_expect[key];
    pipe_expect.delete(key);
    check(!entry.must_die, $sformatf(
          "%s dispatched an instruction with an uncorrectable operand", name));
    check(!warp_dead[request.slot] || cycle <= kill_cycle[request.slot] + 3, $sformatf(
          "%s dispatched for a killed CTA", name));
    check(
        request.op == entry.issue.dec.op && request.mask == entry.issue.mask
          && request.wr_rd == entry.issue.dec.wr_rd && int'(request.cta) == warp_cta[request.slot],
        $sformatf("%s request fields of slot %0d r%0d", name, request.slot, request.rd));
    check(operands_match(entry, request.mask, request.a, request.b, request.c, 1), $sformatf(
          "%s operands of slot %0d r%0d", name, request.slot, request.rd));
    wb = '0;
    wb.valid = 1'b1;
    wb.slot = request.slot;
    wb.cta = request.cta;
    wb.rd = request.rd;
    wb.mask = request.mask;
    wb.sb_clear = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) begin
      wb.data[lane] = mix(request.op, request.a[lane], request.b[lane], request.c[lane], lane);
    end
    check(!wheel[(cycle+latency)%Wheel].valid, $sformatf("%s writeback slot collision", name));
    wheel[(cycle+latency)%Wheel] = wb;
  endtask

  task automatic observe_ordered();
    expect_t entry;
    int slot = ord_lane.slot;
    if (!ord_lane.valid) return;
    count_ordered++;
    last_progress = cycle;
    check(int'(ord_lane.slot) == pending_gnt_slot, "ordered lane for a slot that was not granted");
    if (!ord_expect.exists(slot)) begin
      check(0, $sformatf("ordered lane of slot %0d with no instruction", slot));
      return;
    end
    entry = ord_expect[slot];
    ord_expect.delete(slot);
    ord_inflight[slot] = 0;
    check(!entry.must_die, "ordered path sent an instruction with an uncorrectable operand");
    check(
        ord_lane.pc == entry.issue.pc && ord_lane.mask == entry.issue.mask
          && ord_lane.dec == entry.issue.dec && int'(ord_lane.cta) == warp_cta[slot],
        $sformatf("ordered lane fields of slot %0d", slot));
    check(operands_match(entry, ord_lane.mask, ord_lane.a, ord_lane.b, '0, 0), $sformatf(
          "ordered operands of slot %0d", slot));
    if (ord_lane.dec.wr_rd) begin
      // Load data returns in one or two pieces, the last one clears the scoreboard
      lmask_t first = ord_lane.mask & lmask_t'(rand_word());
      lmask_t second = ord_lane.mask & ~first;
      int ready_cycle = cycle + rand_range(2, 24);
      piece_t piece;
      piece.wb = '0;
      piece.wb.valid = 1'b1;
      piece.wb.slot = ord_lane.slot;
      piece.wb.cta = ord_lane.cta;
      piece.wb.rd = ord_lane.dec.rd;
      for (int lane = 0; lane < Lanes; lane++) begin
        piece.wb.data[lane] = ord_lane.a[lane] ^ 32'h5a5a_0000 ^ word_t'(lane);
      end
      if (first != '0) begin
        piece.wb.mask = first;
        piece.wb.sb_clear = (second == '0);
        piece.ready_cycle = ready_cycle;
        lsu_pieces.push_back(piece);
      end
      if (second != '0) begin
        piece.wb.mask = second;
        piece.wb.sb_clear = 1'b1;
        piece.ready_cycle = ready_cycle + rand_range(0, 4);
        lsu_pieces.push_back(piece);
      end
    end
  endtask

  task automatic expect_push(wb_t wb);
    if (!wb.valid) return;
    bank_expect[bank_index(wb.slot, wb.rd)].push_back(wb);
  endtask

  // A write of a dead CTA is dropped at the bank, so queued writes of dead
  // warps may leave the front of the expected queue without a commit
  task automatic observe_commits();
    for (int bank = 0; bank < NumBanks; bank++) begin
      wb_t expected;
      if (sb_clear[bank].valid && warp_dead[sb_clear[bank].slot] && !wr_obs[bank].valid) begin
        count_dropped++;
        if (bank_expect[bank].size() != 0 && bank_expect[bank][0].slot == sb_clear[bank].slot
            && bank_expect[bank][0].rd == sb_clear[bank].rd)
          void'(bank_expect[bank].pop_front());
      end else if (sb_clear[bank].valid) begin
        check(
            wr_obs[bank].valid && wr_obs[bank].sb_clear && sb_clear[bank].slot == wr_obs[bank].slot
              && sb_clear[bank].rd == wr_obs[bank].rd,
            "scoreboard clear without its write");
      end
      if (wr_obs[bank].valid) begin
        check(!dead_at_write[warp_cta[wr_obs[bank].slot]],
              $sformatf("bank %0d committed a write of a dead CTA", bank));
        while (bank_expect[bank].size() != 0 && warp_dead[bank_expect[bank][0].slot]
               && !(bank_expect[bank][0] == wr_obs[bank])) begin
          void'(bank_expect[bank].pop_front());
          count_dropped++;
        end
      end
      if (!wr_obs[bank].valid) continue;
      count_commit++;
      if (wr_obs[bank].mask != '1) count_partial++;
      if (bank_expect[bank].size() == 0) begin
        check(0, $sformatf("bank %0d committed a write that was never sent", bank));
        continue;
      end
      expected = bank_expect[bank].pop_front();
      check(wr_obs[bank] == expected, $sformatf("bank %0d write out of order or altered", bank));
      check(bank_index(wr_obs[bank].slot, wr_obs[bank].rd) == bank,
            "write committed in the wrong bank");
      for (int lane = 0; lane < Lanes; lane++) begin
        if (expected.mask[lane]) shadow[expected.slot][expected.rd][lane] = expected.data[lane];
      end
      if (expected.sb_clear) begin
        check(sb_clear[bank].valid, "write with sb_clear gave no scoreboard clear");
        reg_pending[expected.slot][expected.rd] = 0;
      end
    end
  endtask

  task automatic observe_errors();
    if (kill_req != '0) begin
      count_kill_req++;
      kill_seen |= kill_req;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      err_evt_t record = err[bank];
      if (!record.valid) continue;
      record_log.push_back(record);
      record_cycle.push_back(cycle);
      check(record.rec.warp[6:5] == slice_t'(Slice), "error record names another slice");
      check(record.rec.addr[9:8] == bank_t'(bank), "error record names the row of another bank");
      case (record.rec.cls)
        ErrRfCorrected: begin
          count_corrected++;
          check(!record.irq, "corrected error raised the interrupt");
        end
        ErrRfUncorrected: begin
          count_uncorrected++;
          check(record.irq, "uncorrectable error without the interrupt");
        end
        ErrRfUnconsumed: begin
          count_unconsumed++;
          check(!record.irq, "unconsumed error raised the interrupt");
        end
        default: check(0, "unexpected error class");
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Main clocked process
  // ---------------------------------------------------------------------------

  function automatic bit random_bit(int percent);
    return rand_range(0, 99) < percent;
  endfunction

  task automatic inject_single();
    int slot = rand_range(0, TrafficWarps - 1);
    int register_index = rand_range(0, 23);
    int bank = bank_index(slot, register_index);
    int row = row_index(slot, register_index);
    int lane = rand_range(0, Lanes - 1);
    code_row_t stored;
    if (warp_dead[slot] || !row_is_valid(bank, row)) return;
    stored = ram_row(bank, row);
    for (int other = 0; other < Lanes; other++) begin
      if (secded_syndrome(stored[other]) != '0) return;
    end
    flip_bit(bank, row, lane * CodeBits + rand_range(0, CodeBits - 1));
    count_injected++;
  endtask

  issue_t taken;
  bit taken_valid;

  // Stimulus is driven one time unit after the edge, so that the assertions
  // inside the design sample the values of the cycle that just ended.
  always @(posedge clk) begin
    if (rst_ni) begin
      // Events of the cycle that ended
      taken_valid = issue.valid && coll_free;
      taken = issue;
      if (issue.valid) count_offer++;
      if (issue.valid && !coll_free) count_stall++;
      if (phase == PhaseStream) begin
        stream_cycles++;
        if (issue.valid && !coll_free) stream_stall++;
        if (taken_valid) stream_issue++;
      end
      if (taken_valid) begin
        record_issue(issue,
                     directed_die.size() != 0 && issue == directed_queue[0] && directed_die[0]);
        if (phase == PhaseDirected && directed_queue.size() != 0 && issue == directed_queue[0]) begin
          void'(directed_queue.pop_front());
          void'(directed_die.pop_front());
        end
      end

      if (sfu_req.valid) begin
        check(cycle >= sfu_free_cycle, "SFU request while the SFU was busy");
        sfu_free_cycle = cycle + SfuOccupancy;
      end
      observe_pipe(int_req, IntLat, int_wheel, "int");
      observe_pipe(fma_req, FmaLat, fma_wheel, "fma");
      observe_pipe(sfu_req, SfuLat, sfu_wheel, "sfu");
      observe_ordered();

      expect_push(int_wb);
      expect_push(fma_wb);
      expect_push(sfu_wb);
      if (lsu_wb.valid && lsu_ready) begin
        expect_push(lsu_wb);
        void'(lsu_pieces.pop_front());
        count_lsu++;
      end
      observe_commits();
      observe_errors();

      // Scrub rewrites
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (rf_cmd[bank].op == RfScrub) scrub_writes++;
      end

      // Next cycle's stimulus
      if (!(issue.valid && !coll_free)) begin
        issue_t next;
        next = '0;
        if (phase == PhaseRandom && random_bit(85)) begin
          for (int attempt = 0; attempt < 4; attempt++) begin
            issue_t candidate;
            candidate = random_issue(rand_range(0, TrafficWarps - 1));
            if (!warp_dead[candidate.slot] && !hazard(candidate, taken, taken_valid)) begin
              next = candidate;
              break;
            end
          end
        end else if (phase == PhaseStream) begin
          for (int attempt = 0; attempt < 8; attempt++) begin
            issue_t candidate;
            candidate = stream_issue_for(rand_range(0, TrafficWarps - 1));
            if (!warp_dead[candidate.slot] && !hazard(candidate, taken, taken_valid)) begin
              next = candidate;
              break;
            end
          end
        end else if (phase == PhaseFill) begin
          for (int attempt = 0; attempt < 8; attempt++) begin
            issue_t candidate;
            candidate = fill_issue_for(rand_range(0, TrafficWarps - 1));
            if (!warp_dead[candidate.slot] && !hazard(candidate, taken, taken_valid)) begin
              next = candidate;
              break;
            end
          end
        end else if (phase == PhaseDirected && directed_queue.size() != 0) begin
          if (!hazard(directed_queue[0], taken, taken_valid)) next = directed_queue[0];
        end
        issue <= #1 next;
      end

      // The request of a granted slot stays visible for one more cycle, so
      // the slot is not granted again right away
      begin
        int candidates[$];
        ord_gnt_t gnt;
        candidates = {};
        gnt = '0;
        for (int slot = 0; slot < MaxSlots; slot++) begin
          if (ord_req.ready[slot]) begin
            check(ord_req.group[slot] == smask_t'(1 << Slice),
                  "ordered request with a foreign group");
            if (!(slot == last_gnt_slot && cycle - last_gnt_cycle <= 2) && slot != withheld_slot)
              candidates.push_back(slot);
          end
        end
        if (candidates.size() != 0 && random_bit(70)) begin
          int pick;
          pick = candidates[rand_range(0, candidates.size()-1)];
          gnt.valid = 1'b1;
          gnt.slot = slot_t'(pick);
          gnt.group = smask_t'(1 << Slice);
          last_gnt_slot = pick;
          last_gnt_cycle = cycle;
        end
        if (ord_gnt.valid) pending_gnt_slot = ord_gnt.slot;
        ord_gnt <= #1 gnt;
      end

      // Pipe writebacks and the SFU's ready
      int_wb <= #1 int_wheel[(cycle+1)%Wheel];
      fma_wb <= #1 fma_wheel[(cycle+1)%Wheel];
      sfu_wb <= #1 sfu_wheel[(cycle+1)%Wheel];
      int_wheel[(cycle+1)%Wheel] = '0;
      fma_wheel[(cycle+1)%Wheel] = '0;
      sfu_wheel[(cycle+1)%Wheel] = '0;
      sfu_ready <= #1 (cycle + 2 >= sfu_free_cycle) && (phase == PhaseStream || random_bit(80));

      // LSU writebacks, held until accepted
      if (lsu_pieces.size() != 0 && lsu_pieces[0].ready_cycle <= cycle + 1)
        lsu_wb <= #1 lsu_pieces[0].wb;
      else lsu_wb <= #1'0;

      // Partial LSU writes into bank 0 beside the fill traffic
      if (phase == PhaseFill && lsu_pieces.size() < 2 && random_bit(30)) begin
        int slot;
        int register_index;
        slot = rand_range(0, TrafficWarps - 1);
        register_index = fill_reg(slot, 0, rand_range(6, 15));
        if (!warp_dead[slot] && !reg_pending[slot][register_index]) begin
          piece_t piece;
          piece.wb = '0;
          piece.wb.valid = 1'b1;
          piece.wb.slot = slot_t'(slot);
          piece.wb.cta = cta_t'(warp_cta[slot]);
          piece.wb.rd = reg_t'(register_index);
          piece.wb.mask = 8'hf0;
          piece.wb.sb_clear = 1'b1;
          for (int lane = 0; lane < Lanes; lane++) piece.wb.data[lane] = rand_word();
          piece.ready_cycle = cycle + 1;
          reg_pending[slot][register_index] = 1;
          lsu_pieces.push_back(piece);
        end
      end
      if (phase == PhaseFill) begin
        if (queue_count(0) > fill_peak) fill_peak = queue_count(0);
        if (queue_count(0) == WqDepth) fill_full++;
      end

      // Random single-bit upsets
      if (phase == PhaseRandom && random_inject != 0 && random_bit(1)) inject_single();

      // Bank progress: a bank with work waiting never idles for long
      for (int bank = 0; bank < NumBanks; bank++) begin
        bit has_work;
        has_work = wq_count[bank] != '0 || u_coll.u_arb.scrub_valid[bank];
        for (int coll = 0; coll < 8; coll++) begin
          for (int k = 0; k < 3; k++) begin
            if (u_coll.pending_q[coll][k] && u_coll.src_bank_q[coll][k] == bank_t'(bank))
              has_work = 1;
          end
        end
        if (has_work && rf_cmd[bank].op == RfIdle) bank_idle[bank]++;
        else bank_idle[bank] = 0;
        check(bank_idle[bank] < 4, $sformatf("bank %0d idle with work waiting", bank));
      end

      // The bank wrote in the cycle before its commit shows
      dead_at_write = cta_dead;

      // Presence: a slot with an instruction held since the last cycle, or a
      // write still to commit, must show busy in the registered vectors
      begin
        slot_vec_t held;
        slot_vec_t queued;
        held = '0;
        queued = '0;
        foreach (pipe_expect[key]) held[key/64] = 1'b1;
        foreach (ord_expect[key]) held[key] = 1'b1;
        for (int bank = 0; bank < NumBanks; bank++) begin
          foreach (bank_expect[bank][index]) queued[bank_expect[bank][index].slot] = 1'b1;
        end
        for (int slot = 0; slot < NumWarps; slot++) begin
          if (warp_dead[slot]) continue;
          check(!(held_prior[slot] && held_last[slot]) || coll_busy_slots[slot],
                $sformatf("slot %0d holds a collector but shows idle", slot));
          check(!queued_last[slot] || rf_busy_slots[slot],
                $sformatf("slot %0d has a write queued but shows idle", slot));
        end
        held_prior = held_last;
        held_last = held;
        queued_last = queued;
      end

      // Ordered instructions in collectors: those expected at the last edge,
      // less the one whose lane shows now. Dead warps and the cycles right
      // after a kill are left out, because a kill frees collectors without a
      // lane.
      begin
        bit any_dead;
        bit lane_counts;
        any_dead = 0;
        foreach (ord_expect[slot]) if (warp_dead[slot]) any_dead = 1;
        if (kill.valid) last_kill_seen = cycle;
        // Branches stay out of the share, so only LSU-path instructions count
        lane_counts = ord_lane.valid && ord_lane.dec.op != OpBra;
        if (!any_dead && !ord_dead_last && cycle - last_kill_seen > 8) begin
          check(int'(ord_held) == ord_count_last - int'(lane_counts),
                $sformatf("ordered count %0d, expected %0d", ord_held, ord_count_last - int'(lane_counts)));
        end
        ord_count_last = 0;
        foreach (ord_expect[slot]) if (ord_expect[slot].issue.dec.op != OpBra) ord_count_last++;
        ord_dead_last = any_dead;
      end

      // Progress: nothing may sit in a collector for long
      if (!coll_busy) last_progress = cycle;
      check(cycle - last_progress < 400, "collectors made no progress for 400 cycles");
      if (cycle - last_progress >= 400) last_progress = cycle;

      cycle++;
    end
  end

  // Scrub locks, as seen on the bank commands. A scrub reads its row in the
  // cycle after the command and rewrites it two cycles after the command, so
  // the collector must show busy through both even when no other work is
  // left.
  logic [NumBanks-1:0] scrub_cmd_last;
  logic [NumBanks-1:0] scrub_cmd_prior;

  always @(posedge clk) begin
    if (!rst_ni) begin
      scrub_cmd_last = '0;
      scrub_cmd_prior = '0;
    end else begin
      for (int bank = 0; bank < NumBanks; bank++) begin
        check(!u_rf.bank_scrub[bank] || scrub_cmd_prior[bank],
              $sformatf("bank %0d rewrote a row without a scrub command", bank));
        check(!scrub_cmd_last[bank] || coll_busy,
              $sformatf("collector idle while bank %0d is held for a scrub", bank));
        check(!scrub_cmd_prior[bank] || coll_busy,
              $sformatf("collector idle while bank %0d rewrites a scrubbed row", bank));
      end
      scrub_cmd_prior = scrub_cmd_last;
      for (int bank = 0; bank < NumBanks; bank++) scrub_cmd_last[bank] = rf_cmd[bank].op == RfScrub;
    end
  end

  // Corrected reads per cycle
  bit watch_banks = 0;
  int multi_bank_cycles = 0;
  int multi_bank_run = 0;
  int multi_bank_longest = 0;

  always @(posedge clk) begin
    if (rst_ni && watch_banks) begin
      int corrected_banks;
      corrected_banks = 0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (u_coll.u_read.result_tag_q[bank].valid && u_coll.u_read.result_q[bank].single_err != '0)
          corrected_banks++;
      end
      if (corrected_banks >= 2) begin
        multi_bank_cycles++;
        multi_bank_run++;
        if (multi_bank_run > multi_bank_longest) multi_bank_longest = multi_bank_run;
      end else begin
        multi_bank_run = 0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic setup_warps();
    for (int cta = 0; cta < MaxCtas; cta++) begin
      cta_info[cta] = '0;
      cta_info[cta].valid = 1'b1;
      cta_info[cta].cta_id = 32'h100 + 32'(cta) * 32'h11;
      cta_info[cta].threads = tcount_t'(64 + cta);
      cta_info[cta].param_addr = 32'h8000_0000 + 32'(cta) * 32'h40;
    end
    for (int slot = 0; slot < NumWarps; slot++) begin
      @(posedge clk);
      rf_clear <= #1 '{
          valid: 1'b1,
          row_base: row_t'(slot * RowsPerWarp),
          row_count: 5'(RowsPerWarp)
      };
      @(posedge clk);
      rf_clear <= #1'0;
      while (!rf_clear_done) @(posedge clk);
      warp_cta[slot] = slot / 2;
      warp_dead[slot] = 0;
      ord_inflight[slot] = 0;
      kill_cycle[slot] = 0;
      warp_init <= #1'0;
      warp_init.valid <= #1 1'b1;
      warp_init.warp <= #1 warp_id(slice_t'(Slice), slot_t'(slot));
      warp_init.cta <= #1 cta_t'(slot / 2);
      warp_init.live <= #1'1;
      warp_init.row_base <= #1 row_t'(slot * RowsPerWarp);
      warp_init.row_count <= #1 5'(RowsPerWarp);
      warp_init.tid_base <= #1 tid_t'(slot * Lanes);
      @(posedge clk);
      warp_init <= #1'0;
      for (int register_index = 0; register_index < NumRegs; register_index++) begin
        shadow[slot][register_index] = '0;
        reg_pending[slot][register_index] = 0;
      end
    end
  endtask

  task automatic drain(int limit);
    int waited = 0;
    while (waited < limit && (issue.valid || coll_busy || lsu_pieces.size() != 0 || directed_queue.size() != 0
           || u_rf.g_bank[0].u_queue.count != 0 || u_rf.g_bank[1].u_queue.count != 0
           || u_rf.g_bank[2].u_queue.count != 0 || u_rf.g_bank[3].u_queue.count != 0)) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(20);
    check(waited < limit, "traffic did not drain");
  endtask

  // Every register of every live warp is read back, which also scrubs any
  // remaining single-bit upset
  task automatic read_sweep();
    for (int slot = 0; slot < NumWarps; slot++) begin
      if (warp_dead[slot]) continue;
      for (int register_index = 0; register_index < 24; register_index += 3) begin
        dec_t dec = base_dec(OpFfma, PipeFma);
        {dec.use_ra, dec.use_rb, dec.use_rc, dec.wr_rd} = 4'b1111;
        dec.ra = reg_t'(register_index);
        dec.rb = reg_t'(register_index + 1);
        dec.rc = reg_t'(register_index + 2);
        dec.rd = reg_t'(40 + register_index / 3);
        directed_queue.push_back(make_issue(slot, dec, '1));
        directed_die.push_back(0);
      end
    end
  endtask

  // Every row holds clean codewords equal to the shadow, or is still invalid
  // and the shadow is zero
  task automatic check_arrays(int skip_slot, int skip_reg);
    int mismatches = 0;
    int dirty = 0;
    for (int slot = 0; slot < NumWarps; slot++) begin
      if (warp_dead[slot]) continue;
      for (int register_index = 0; register_index < NumRegs; register_index++) begin
        int bank = bank_index(slot, register_index);
        int row = row_index(slot, register_index);
        code_row_t stored = ram_row(bank, row);
        if (slot == skip_slot && register_index == skip_reg) continue;
        for (int lane = 0; lane < Lanes; lane++) begin
          word_t value = row_is_valid(bank, row) ? stored[lane][31:0] : '0;
          if (row_is_valid(bank, row) && secded_syndrome(stored[lane]) != '0) dirty++;
          if (value !== shadow[slot][register_index][lane]) mismatches++;
        end
      end
    end
    check(mismatches == 0, $sformatf("%0d array lanes differ from the shadow model", mismatches));
    check(dirty == 0, $sformatf("%0d codewords still hold an error after the sweep", dirty));
  endtask

  task automatic check_rows_invalid(string when);
    int valid_rows = 0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int row = 0; row < Cfg.rf_rows; row++) valid_rows += int'(row_is_valid(bank, row));
    end
    check(valid_rows == 0, $sformatf("%0d rows valid %s without a write", valid_rows, when));
  endtask

  task automatic write_reg(int slot, int register_index, word_t value);
    dec_t dec = base_dec(OpMovi, PipeInt);
    {dec.imm_b, dec.wr_rd} = 2'b11;
    dec.rd = reg_t'(register_index);
    dec.imm = value;
    directed_queue.push_back(make_issue(slot, dec, '1));
    directed_die.push_back(0);
    drain(1000);
  endtask

  // Three same-bank sources meeting a queued write and a scrub
  task automatic directed_same_bank();
    dec_t dec;
    code_row_t stored;
    int corrected_before;
    write_reg(0, 12, 32'h1200_0000);
    corrected_before = count_corrected;
    // A single-bit upset in r12 of warp 0 queues a scrub of bank 0
    flip_bit(bank_index(0, 12), row_index(0, 12), 3 * CodeBits + 17);
    dec = base_dec(OpAdd, PipeInt);
    {dec.use_ra, dec.imm_b, dec.wr_rd} = 3'b111;
    dec.ra = 12;
    dec.rd = 13;
    dec.imm = 32'd5;
    directed_queue.push_back(make_issue(0, dec, '1));
    directed_die.push_back(0);
    // A write into bank 0 and the three-source read right behind it
    dec = base_dec(OpMovi, PipeInt);
    {dec.imm_b, dec.wr_rd} = 2'b11;
    dec.rd = 16;
    dec.imm = 32'hcafe_0016;
    directed_queue.push_back(make_issue(0, dec, '1));
    directed_die.push_back(0);
    dec = base_dec(OpFfma, PipeFma);
    {dec.use_ra, dec.use_rb, dec.use_rc, dec.wr_rd} = 4'b1111;
    dec.ra = 0;
    dec.rb = 4;
    dec.rc = 8;
    dec.rd = 1;
    directed_queue.push_back(make_issue(0, dec, '1));
    directed_die.push_back(0);
    dec.ra = 16;
    dec.rb = 20;
    dec.rc = 12;
    dec.rd = 2;
    directed_queue.push_back(make_issue(0, dec, '1));
    directed_die.push_back(0);
    drain(2000);
    check(count_corrected == corrected_before + 1, "same-bank case: corrected record missing");
    stored = ram_row(bank_index(0, 12), row_index(0, 12));
    check(secded_syndrome(stored[3]) == '0, "same-bank case: r12 was not scrubbed");
  endtask

  // Three reads of one bank allocated while a scrub of that bank is queued.
  // A stream of partial LSU writes into the bank keeps it from taking the
  // scrub at once, and the third source is the row being scrubbed, so its
  // read still sees the upset.
  task automatic directed_same_bank_scrub();
    dec_t dec;
    wb_t wb;
    piece_t piece;
    int slot = 0;
    int sources[3] = '{4, 8, 12};
    word_t values[3] = '{32'h0400_1111, 32'h0800_2222, 32'h0c00_3333};
    int bank = bank_index(slot, 12);
    int row = row_index(slot, 12);
    int writer = 1;
    int targets[5] = '{47, 51, 55, 59, 63};
    int destination = 17;
    int corrected_before;
    int waited;
    bit collided = 0;
    bit dispatched = 0;
    bit rewritten = 0;
    code_row_t stored;

    foreach (sources[index]) begin
      check(bank_index(slot, sources[index]) == bank, "same-bank scrub: sources in different banks");
      write_reg(slot, sources[index], values[index]);
    end
    foreach (targets[index]) write_reg(writer, targets[index], 32'h4700_0000 + 32'(index));
    corrected_before = count_corrected;
    flip_bit(bank, row, 5 * CodeBits + 11);

    // Partial writes of warp 1 into the same bank, none into a source row
    for (int index = 0; index < 12; index++) begin
      int target = targets[index % 5];
      check(bank_index(writer, target) == bank, "same-bank scrub: LSU write outside the bank");
      reg_pending[writer][target] = 1;
      wb = '0;
      wb.valid = 1'b1;
      wb.slot = slot_t'(writer);
      wb.cta = cta_t'(warp_cta[writer]);
      wb.rd = reg_t'(target);
      wb.mask = (index % 2 == 0) ? 8'hc3 : 8'h18;
      wb.sb_clear = 1'b1;
      for (int lane = 0; lane < Lanes; lane++) wb.data[lane] = 32'h6600_0000 + 32'(index * 16 + lane);
      piece.wb = wb;
      piece.ready_cycle = 0;
      lsu_pieces.push_back(piece);
    end

    // A read of the upset row queues the scrub
    dec = base_dec(OpAdd, PipeInt);
    {dec.use_ra, dec.imm_b, dec.wr_rd} = 3'b111;
    dec.ra = 12;
    dec.rd = 13;
    dec.imm = 32'd7;
    directed_queue.push_back(make_issue(slot, dec, '1));
    directed_die.push_back(0);
    waited = 0;
    while (count_corrected == corrected_before && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 200, "same-bank scrub: no corrected record for the upset row");

    dec = base_dec(OpFfma, PipeFma);
    {dec.use_ra, dec.use_rb, dec.use_rc, dec.wr_rd} = 4'b1111;
    dec.ra = reg_t'(sources[0]);
    dec.rb = reg_t'(sources[1]);
    dec.rc = reg_t'(sources[2]);
    dec.rd = reg_t'(destination);
    directed_queue.push_back(make_issue(slot, dec, '1));
    directed_die.push_back(0);

    // Values of the cycle that just ended. Operands are compared with the
    // values written above, the rewrite with the row's address.
    for (int step = 0; step < 300 && !(dispatched && rewritten); step++) begin
      @(posedge clk);
      for (int coll = 0; coll < 8; coll++) begin
        if (u_coll.pending_q[coll] == 3'b111 && u_coll.slot_q[coll] == slot_t'(slot)
            && u_coll.src_bank_q[coll][0] == bank_t'(bank) && u_coll.src_bank_q[coll][1] == bank_t'(bank)
            && u_coll.src_bank_q[coll][2] == bank_t'(bank) && u_coll.u_arb.scrub_valid[bank])
          collided = 1;
      end
      if (fma_req.valid && int'(fma_req.slot) == slot && int'(fma_req.rd) == destination) begin
        dispatched = 1;
        for (int lane = 0; lane < Lanes; lane++) begin
          check(fma_req.a[lane] == values[0] && fma_req.b[lane] == values[1] && fma_req.c[lane] == values[2],
                $sformatf("same-bank scrub: lane %0d operands wrong", lane));
        end
      end
      if (u_rf.bank_scrub[bank] && u_rf.bank_scrub_row[bank] == row_t'(row)) rewritten = 1;
    end
    drain(2000);

    check(collided, "same-bank scrub: three reads and the scrub never pending together");
    check(dispatched, "same-bank scrub: the FMA never dispatched");
    check(rewritten, "same-bank scrub: the scrubbed row was never rewritten");
    check(count_corrected >= corrected_before + 1 && count_corrected <= corrected_before + 2,
          "same-bank scrub: one corrected record per read of the upset row expected");
    stored = ram_row(bank, row);
    for (int lane = 0; lane < Lanes; lane++) begin
      check(secded_syndrome(stored[lane]) == '0 && stored[lane] == secded_encode(values[2]),
            $sformatf("same-bank scrub: lane %0d of the scrubbed row wrong", lane));
    end
  endtask

  // A partial write racing a scrub of one row
  task automatic directed_partial_vs_scrub(int lane_flip);
    dec_t dec;
    wb_t wb;
    piece_t piece;
    int slot = 1;
    int register_index = 20;
    int bank = bank_index(slot, register_index);
    int row = row_index(slot, register_index);
    int corrected_before;
    code_row_t stored;
    write_reg(slot, register_index, 32'h2000_0000);
    corrected_before = count_corrected;
    flip_bit(bank, row, lane_flip * CodeBits + 9);
    dec = base_dec(OpAdd, PipeInt);
    {dec.use_ra, dec.imm_b, dec.wr_rd} = 3'b111;
    dec.ra = reg_t'(register_index);
    dec.rd = reg_t'(register_index + 1);
    directed_queue.push_back(make_issue(slot, dec, '1));
    directed_die.push_back(0);
    while (count_corrected == corrected_before) @(posedge clk);
    // Now that the scrub is queued, a load piece writes lanes 0 to 3
    reg_pending[slot][register_index] = 1;
    wb = '0;
    wb.valid = 1'b1;
    wb.slot = slot_t'(slot);
    wb.cta = cta_t'(warp_cta[slot]);
    wb.rd = reg_t'(register_index);
    wb.mask = 8'h0f;
    wb.sb_clear = 1'b1;
    for (int lane = 0; lane < Lanes; lane++) wb.data[lane] = 32'hbeef_0000 + 32'(lane);
    piece.wb = wb;
    piece.ready_cycle = 0;
    lsu_pieces.push_back(piece);
    drain(2000);
    check(reg_pending[slot][register_index] == 0, "partial write versus scrub: write never landed");
    stored = ram_row(bank, row);
    for (int lane = 0; lane < Lanes; lane++) begin
      code_t code = stored[lane];
      check(secded_syndrome(code) == '0 && code[31:0] == shadow[slot][register_index][lane],
            $sformatf("partial write versus scrub: lane %0d wrong after the race", lane));
    end
  endtask

  // One single-bit and one double-bit lane in a row
  task automatic directed_single_double();
    dec_t dec;
    int slot = 2;
    int register_index = 30;
    int bank = bank_index(slot, register_index);
    int row = row_index(slot, register_index);
    int corrected_before;
    int uncorrected_before;
    code_t raw_double;
    code_row_t stored;
    write_reg(slot, register_index, 32'h3000_0000);
    corrected_before   = count_corrected;
    uncorrected_before = count_uncorrected;
    flip_bit(bank, row, 1 * CodeBits + 4);
    flip_bit(bank, row, 6 * CodeBits + 2);
    flip_bit(bank, row, 6 * CodeBits + 35);
    stored = ram_row(bank, row);
    raw_double = stored[6];

    // With lane 6 inactive the row is corrected and scrubbed, and the
    // double-bit lane stays raw
    dec = base_dec(OpAdd, PipeInt);
    {dec.use_ra, dec.imm_b, dec.wr_rd} = 3'b111;
    dec.ra = reg_t'(register_index);
    dec.rd = reg_t'(register_index + 1);
    dec.imm = 32'd1;
    directed_queue.push_back(make_issue(slot, dec, 8'hbf));
    directed_die.push_back(0);
    drain(2000);
    check(count_corrected == corrected_before + 1, "single and double: corrected record missing");
    check(count_uncorrected == uncorrected_before,
          "single and double: inactive lane killed the warp");
    check(kill_seen == '0, "single and double: kill request for an inactive lane");
    stored = ram_row(bank, row);
    check(secded_syndrome(stored[1]) == '0, "single and double: lane 1 not scrubbed");
    check(stored[6] == raw_double, "single and double: scrub touched the double-bit lane");

    // With lane 6 active the instruction is poisoned. It holds its collector,
    // writes nothing and leaves its destination pending until the kill.
    dec.rd = reg_t'(register_index + 2);
    directed_queue.push_back(make_issue(slot, dec, '1));
    directed_die.push_back(1);
    wait_cycles(60);
    check(count_uncorrected == uncorrected_before + 1,
          "single and double: uncorrectable record missing");
    check(kill_seen[warp_cta[slot]], "single and double: no kill request for the CTA");
    check(pipe_expect.exists(pipe_key(slot, register_index + 2)),
          "single and double: dropped instruction left");
    check(coll_busy && coll_busy_slots[slot], "single and double: poisoned collector released before the kill");
    check(reg_pending[slot][register_index+2], "single and double: poisoned destination written");
    pipe_expect.delete(pipe_key(slot, register_index + 2));
    warp_dead[slot] = 1;
    warp_dead[slot^1] = 1;
    kill_cycle[slot] = cycle;
    kill_cycle[slot^1] = cycle;
    kill <= #1 '{valid: 1'b1, cta: cta_t'(warp_cta[slot])};
    @(posedge clk);
    kill <= #1'0;
    drain(2000);
    check(reg_pending[slot][register_index+2], "single and double: poisoned destination written after the kill");
    check(!coll_busy_slots[slot] && !rf_busy_slots[slot], "single and double: slot still present after the kill");
  endtask

  // A store whose data has a consumed double-bit error is never presented to
  // the ordered path. Its collector stays taken until the CTA is dead.
  task automatic directed_poison_ordered();
    dec_t dec;
    int slot = 6;
    int register_index = 33;
    int bank = bank_index(slot, register_index);
    int row = row_index(slot, register_index);
    int uncorrected_before;
    bit presented;
    write_reg(slot, register_index, 32'h6600_0000);
    uncorrected_before = count_uncorrected;
    flip_bit(bank, row, 2 * CodeBits + 5);
    flip_bit(bank, row, 2 * CodeBits + 30);
    dec = base_dec(OpStg, PipeMem);
    {dec.use_ra, dec.use_rb} = 2'b11;
    dec.ra = 0;
    dec.rb = reg_t'(register_index);
    dec.imm = 32'h40;
    directed_queue.push_back(make_issue(slot, dec, '1));
    directed_die.push_back(1);
    presented = 0;
    repeat (80) begin
      @(posedge clk);
      if (ord_req.ready[slot] || (ord_lane.valid && ord_lane.slot == slot_t'(slot))) presented = 1;
    end
    check(!presented, "poisoned store: presented to the ordered path");
    check(count_uncorrected == uncorrected_before + 1, "poisoned store: uncorrectable record missing");
    check(kill_seen[warp_cta[slot]], "poisoned store: no kill request for the CTA");
    check(ord_expect.exists(slot), "poisoned store: left the collectors");
    check(coll_busy_slots[slot], "poisoned store: slot shows idle while its collector is held");
    ord_expect.delete(slot);
    ord_inflight[slot] = 0;
    warp_dead[slot] = 1;
    warp_dead[slot^1] = 1;
    kill_cycle[slot] = cycle;
    kill_cycle[slot^1] = cycle;
    kill <= #1 '{valid: 1'b1, cta: cta_t'(warp_cta[slot])};
    @(posedge clk);
    kill <= #1'0;
    drain(2000);
    check(!coll_busy_slots[slot] && !coll_busy, "poisoned store: collector not freed by the kill");
  endtask

  // Writes already in the pipes when their CTA dies are dropped at the banks
  task automatic directed_dead_writes();
    dec_t dec;
    int slot = 10;
    int commits_before;
    int dropped_before = count_dropped;
    for (int index = 0; index < 6; index++) begin
      write_reg(slot + (index % 2), 52 + index, 32'h5200_0000 + 32'(index));
    end
    commits_before = count_commit;
    for (int index = 0; index < 6; index++) begin
      dec = base_dec(OpMovi, PipeInt);
      {dec.imm_b, dec.wr_rd} = 2'b11;
      dec.rd = reg_t'(52 + index);
      dec.imm = 32'hdead_0000 + 32'(index);
      directed_queue.push_back(make_issue(slot + (index % 2), dec, '1));
      directed_die.push_back(0);
    end
    // Kill as soon as the last one has dispatched, while writebacks are in flight
    while (directed_queue.size() != 0 || pipe_expect.size() != 0) @(posedge clk);
    kill <= #1 '{valid: 1'b1, cta: cta_t'(warp_cta[slot])};
    warp_dead[slot] = 1;
    warp_dead[slot+1] = 1;
    kill_cycle[slot] = cycle;
    kill_cycle[slot+1] = cycle;
    @(posedge clk);
    kill <= #1'0;
    drain(2000);
    check(!rf_busy_slots[slot] && !rf_busy_slots[slot+1], "dead writes: slots still present");
    for (int index = 0; index < 6; index++) begin
      int register_index = 52 + index;
      int owner = slot + (index % 2);
      code_row_t stored = ram_row(bank_index(owner, register_index), row_index(owner, register_index));
      check(stored[0][31:0] == 32'h5200_0000 + 32'(index) || stored[0][31:0] == 32'hdead_0000 + 32'(index),
            "dead writes: row holds neither value");
      if (stored[0][31:0] == 32'hdead_0000 + 32'(index)) dead_landed++;
    end
    $display("dead writes: %0d of 6 landed before the kill, %0d commits, %0d writes dropped", dead_landed,
             count_commit - commits_before, count_dropped);
    check(count_dropped > dropped_before, "dead writes: no write was dropped");
  endtask

  // A ready ordered instruction whose grant never comes (as for a gang member
  // whose sibling copy was poisoned) is freed by the dead bit alone
  task automatic directed_dead_ordered();
    dec_t dec;
    int slot = 8;
    bit sent;
    withheld_slot = slot;
    dec = base_dec(OpStg, PipeMem);
    {dec.use_ra, dec.use_rb} = 2'b11;
    dec.ra = 1;
    dec.rb = 2;
    directed_queue.push_back(make_issue(slot, dec, '1));
    directed_die.push_back(0);
    while (!ord_req.ready[slot]) @(posedge clk);
    wait_cycles(20);
    check(ord_req.ready[slot] && coll_busy_slots[slot], "dead ordered: store not waiting for its grant");
    warp_dead[slot] = 1;
    warp_dead[slot+1] = 1;
    kill_cycle[slot] = cycle;
    kill_cycle[slot+1] = cycle;
    kill <= #1 '{valid: 1'b1, cta: cta_t'(warp_cta[slot])};
    @(posedge clk);
    kill <= #1'0;
    sent = 0;
    repeat (4) begin
      @(posedge clk);
      if (ord_lane.valid && ord_lane.slot == slot_t'(slot)) sent = 1;
    end
    check(!sent, "dead ordered: store left after the kill");
    check(!ord_req.ready[slot] && !coll_busy_slots[slot], "dead ordered: collector not freed by the dead bit");
    ord_expect.delete(slot);
    ord_inflight[slot] = 0;
    withheld_slot = -1;
    drain(2000);
  endtask

  // A kill drops the collectors of its CTA
  task automatic directed_kill();
    dec_t dec;
    int   slot = 4;
    for (int index = 0; index < 6; index++) begin
      dec = base_dec(OpFfma, PipeFma);
      {dec.use_ra, dec.use_rb, dec.use_rc, dec.wr_rd} = 4'b1111;
      dec.ra = reg_t'(index);
      dec.rb = reg_t'(index + 4);
      dec.rc = reg_t'(index + 8);
      dec.rd = reg_t'(48 + index);
      directed_queue.push_back(make_issue(slot + (index % 2), dec, '1));
      directed_die.push_back(0);
    end
    while (directed_queue.size() != 0) @(posedge clk);
    kill <= #1 '{valid: 1'b1, cta: cta_t'(warp_cta[slot])};
    warp_dead[slot] = 1;
    warp_dead[slot+1] = 1;
    kill_cycle[slot] = cycle;
    kill_cycle[slot+1] = cycle;
    @(posedge clk);
    kill <= #1'0;
    // Reads granted at the kill return three cycles later, and presence is registered
    wait_cycles(7);
    check(!coll_busy_slots[slot] && !coll_busy_slots[slot+1], "kill: collectors of the dead CTA not freed at once");
    drain(2000);
    // Whatever had not dispatched by the kill never does
    foreach (pipe_expect[key]) begin
      if (key / 64 == slot || key / 64 == slot + 1) begin
        pipe_expect.delete(key);
      end
    end
    check(!coll_busy, "kill: collectors still busy");
  endtask

  // A scrub that runs while the collector is otherwise empty. A store reads a
  // row with a single-bit upset, and a stream of partial LSU writes into the
  // same bank keeps the scrub queued until the store has left, because queued
  // writes go ahead of a scrub that has not aged. From the store's issue until
  // the rewrite lands the slice has work outstanding, so the collector must
  // show busy in every cycle, or the core's idle bit would rise in the cycle
  // the bank is held between the scrub's read and its rewrite.
  task automatic directed_idle_scrub();
    dec_t dec;
    wb_t wb;
    piece_t piece;
    int slot = 0;
    int register_index = 42;
    int bank = bank_index(slot, register_index);
    int row = row_index(slot, register_index);
    int writer = 1;
    int targets[5] = '{45, 49, 53, 57, 61};
    int corrected_before;
    int step;
    int accepted_at = -1;
    int lane_at = -1;
    int command_at = -1;
    int rewrite_at = -1;
    int idle_at = -1;
    code_row_t stored;

    write_reg(slot, 41, 32'h4100_0000);
    write_reg(slot, register_index, 32'h4200_0000);
    foreach (targets[index]) write_reg(writer, targets[index], 32'h4500_0000 + 32'(index));
    corrected_before = count_corrected;
    flip_bit(bank, row, 3 * CodeBits + 21);

    // Twelve partial writes of warp 1 into the scrub's bank, none into its row
    for (int index = 0; index < 12; index++) begin
      int target = targets[index % 5];
      check(bank_index(writer, target) == bank && row_index(writer, target) != row,
            "idle scrub: LSU write outside the scrub's bank");
      reg_pending[writer][target] = 1;
      wb = '0;
      wb.valid = 1'b1;
      wb.slot = slot_t'(writer);
      wb.cta = cta_t'(warp_cta[writer]);
      wb.rd = reg_t'(target);
      wb.mask = (index % 2 == 0) ? 8'h0f : 8'h3c;
      wb.sb_clear = 1'b1;
      for (int lane = 0; lane < Lanes; lane++) wb.data[lane] = 32'h7700_0000 + 32'(index * 16 + lane);
      piece.wb = wb;
      piece.ready_cycle = 0;
      lsu_pieces.push_back(piece);
    end

    dec = base_dec(OpStg, PipeMem);
    {dec.use_ra, dec.use_rb} = 2'b11;
    dec.ra = 41;
    dec.rb = reg_t'(register_index);
    dec.imm = 32'h80;
    directed_queue.push_back(make_issue(slot, dec, '1));
    directed_die.push_back(0);

    // Values of the cycle that just ended
    for (step = 0; step < 300 && idle_at < 0; step++) begin
      @(posedge clk);
      if (command_at >= 0 && step == command_at + 2) begin
        check(u_rf.bank_scrub[bank] && u_rf.bank_scrub_row[bank] == row_t'(row),
              "idle scrub: no rewrite two cycles after the scrub command");
        rewrite_at = step;
      end
      if (accepted_at >= 0 && (rewrite_at < 0 || rewrite_at == step)) begin
        check(coll_busy, $sformatf("idle scrub: collector idle %0d cycles after the store, before the rewrite",
                                   step - accepted_at));
      end
      if (rewrite_at >= 0 && !coll_busy) idle_at = step;
      if (accepted_at < 0 && issue.valid && coll_free && int'(issue.slot) == slot) accepted_at = step;
      if (ord_lane.valid && int'(ord_lane.slot) == slot) lane_at = step;
      if (rf_cmd[bank].op == RfScrub && rf_cmd[bank].row == row_t'(row)) command_at = step;
    end

    // The lock cycle follows the command, so the store must have left by then
    check(accepted_at >= 0 && lane_at > accepted_at, "idle scrub: the store never left the collectors");
    check(command_at >= lane_at, "idle scrub: the scrub ran while the store was still in the collectors");
    check(idle_at >= 0 && idle_at <= rewrite_at + 4, "idle scrub: collector still busy after the rewrite");
    $display("idle scrub: store in at %0d, lane at %0d, scrub command at %0d, rewrite at %0d, idle at %0d",
             accepted_at, lane_at, command_at, rewrite_at, idle_at);
    drain(1000);
    check(count_corrected == corrected_before + 1, "idle scrub: corrected record missing");
    stored = ram_row(bank, row);
    check(secded_syndrome(stored[3]) == '0 && stored[3][31:0] == 32'h4200_0000, "idle scrub: row not rewritten");
  endtask

  // Corrected reads in every bank of the slice, one per flipped row, after
  // two phases of their own. In the first, rounds of FMAs that read banks 0
  // to 2 in every cycle return corrected reads in three banks at once. In the
  // second, consumed double-bit reads of two other CTAs return in one cycle.
  // Every read must give its own record, and each kill's record must carry
  // the interrupt. The warps are placed again first, so that this case writes
  // every row it reads.
  localparam int BurstRegs = 24;
  localparam int BurstVictims = 2;
  localparam int BurstVictimSlot[BurstVictims] = '{8, 10};
  localparam int BurstVictimReg[BurstVictims] = '{20, 23};
  localparam int BurstMultiCycles = 40;
  localparam int BurstMultiRun = 8;
  localparam int BurstPasses = 16;
  localparam int BurstRounds = 4;
  localparam int BurstRoundIssues = 12;

  function automatic int dirty_codewords();
    int dirty = 0;
    for (int slot = 0; slot < NumWarps; slot++) begin
      if (warp_dead[slot]) continue;
      for (int register_index = 0; register_index < BurstRegs; register_index++) begin
        int bank = bank_index(slot, register_index);
        int row = row_index(slot, register_index);
        code_row_t stored = ram_row(bank, row);
        if (!row_is_valid(bank, row)) continue;
        for (int lane = 0; lane < Lanes; lane++) dirty += int'(secded_syndrome(stored[lane]) != '0);
      end
    end
    return dirty;
  endfunction

  // The k-th register of a slot in a bank, counting from base
  function automatic int bank_reg(int slot, int bank, int k, int base);
    return base + ((bank - slot) % NumBanks + NumBanks) % NumBanks + NumBanks * k;
  endfunction

  function automatic issue_t burst_read(int slot, int sources[3], int destination);
    dec_t dec = base_dec(OpFfma, PipeFma);
    {dec.use_ra, dec.use_rb, dec.use_rc, dec.wr_rd} = 4'b1111;
    dec.ra = reg_t'(sources[0]);
    dec.rb = reg_t'(sources[1]);
    dec.rc = reg_t'(sources[2]);
    dec.rd = reg_t'(destination);
    return make_issue(slot, dec, '1);
  endfunction

  // Rounds of twelve FMAs, each reading one flipped row in each of banks 0 to
  // 2 and writing bank 3. The three banks are read in every cycle, so their
  // scrubs wait to age. The first four FMAs fill the scrub queues and the
  // next eight are held, so every round starts from drained queues.
  task automatic burst_several_banks();
    int corrected_before;
    multi_bank_cycles = 0;
    multi_bank_run = 0;
    multi_bank_longest = 0;
    watch_banks = 1;
    for (int round = 0; round < BurstRounds; round++) begin
      corrected_before = count_corrected;
      for (int index = 0; index < BurstRoundIssues; index++) begin
        int number = round * BurstRoundIssues + index;
        int slot = number % TrafficWarps;
        int k = number / TrafficWarps;
        int sources[3];
        for (int bank = 0; bank < 3; bank++) begin
          sources[bank] = bank_reg(slot, bank, k, 0);
          flip_bit(bank, row_index(slot, sources[bank]), rand_range(0, Lanes * CodeBits - 1));
        end
        directed_queue.push_back(burst_read(slot, sources, bank_reg(slot, 3, k, BurstRegs)));
        directed_die.push_back(0);
      end
      drain(4000);
      check(count_corrected == corrected_before + 3 * BurstRoundIssues, $sformatf(
            "bank burst: %0d corrected records in round %0d of the several-bank reads",
            count_corrected - corrected_before, round));
    end
    watch_banks = 0;
    $display("bank burst: %0d cycles with corrected reads in two banks or more, %0d in a row",
             multi_bank_cycles, multi_bank_longest);
    check(multi_bank_cycles >= BurstMultiCycles && multi_bank_longest >= BurstMultiRun,
          "bank burst: too few cycles with corrected reads in several banks");
  endtask

  // Both victims wait behind older reads of clean rows that leave banks 0 and
  // 1 in the same cycle. Bank 0 gets seven reads from the first blocker's
  // issue on, and bank 1 six reads from one cycle later, so the two victims,
  // issued last, are each the oldest read of their bank in the next cycle.
  task automatic burst_victims();
    issue_t victim[BurstVictims];
    int victim_key[BurstVictims];
    int victim_found[BurstVictims];
    int victim_cycle[BurstVictims];
    cta_vec_t victim_ctas;
    int first_record;
    dec_t dec;
    int blocker_bank[5] = '{0, 1, 0, 1, 0};
    int blocker_count[5] = '{3, 3, 3, 3, 1};

    victim_ctas = '0;
    for (int index = 0; index < BurstVictims; index++) begin
      int bank = bank_index(BurstVictimSlot[index], BurstVictimReg[index]);
      int row = row_index(BurstVictimSlot[index], BurstVictimReg[index]);
      check(bank == index, "bank burst: victim outside its bank");
      victim_key[index] = bank * 256 + row;
      victim_found[index] = 0;
      victim_ctas[warp_cta[BurstVictimSlot[index]]] = 1'b1;
      flip_bit(bank, row, 5);
      flip_bit(bank, row, 23);
    end

    // Blockers of slots 0 to 4, the last with one source in bank 0 and two in bank 2
    foreach (blocker_bank[index]) begin
      int slot = index;
      int sources[3];
      for (int source = 0; source < 3; source++) begin
        sources[source] = source < blocker_count[index] ? bank_reg(slot, blocker_bank[index], source, 0)
                                                        : bank_reg(slot, 2, source, 0);
      end
      directed_queue.push_back(burst_read(slot, sources, bank_reg(slot, 3, 0, BurstRegs)));
      directed_die.push_back(0);
    end
    for (int index = 0; index < BurstVictims; index++) begin
      dec = base_dec(OpAdd, PipeInt);
      {dec.use_ra, dec.imm_b, dec.wr_rd} = 3'b111;
      dec.ra = reg_t'(BurstVictimReg[index]);
      dec.rd = reg_t'(BurstVictimReg[index] + 1);
      dec.imm = 32'd1;
      victim[index] = make_issue(BurstVictimSlot[index], dec, '1);
      directed_queue.push_back(victim[index]);
      directed_die.push_back(1);
    end

    first_record = record_log.size();
    kill_seen = '0;
    while (directed_queue.size() != 0) @(posedge clk);
    wait_cycles(60);

    for (int index = first_record; index < record_log.size(); index++) begin
      err_evt_t record = record_log[index];
      int key = int'(record.rec.addr);
      bit known = 0;
      for (int victim_index = 0; victim_index < BurstVictims; victim_index++) begin
        int slot = BurstVictimSlot[victim_index];
        if (record.rec.cls != ErrRfUncorrected || key != victim_key[victim_index]) continue;
        known = 1;
        victim_found[victim_index]++;
        victim_cycle[victim_index] = record_cycle[index];
        check(record.irq && record.rec.warp == warp_id(slice_t'(Slice), slot_t'(slot))
              && int'(record.rec.cta) == warp_cta[slot] && record.rec.pc == victim[victim_index].pc
              && record.rec.lane == 5'd0, "bank burst: fields of a kill record");
      end
      check(known, $sformatf("bank burst: record of class %0d for row %0h beside the victims",
                             record.rec.cls, key));
    end
    for (int index = 0; index < BurstVictims; index++) begin
      check(victim_found[index] == 1, $sformatf("bank burst: %0d kill records of victim %0d",
                                                victim_found[index], index));
    end
    check(kill_seen == victim_ctas, "bank burst: kill requests differ from the victims' CTAs");
    $display("bank burst: kill records in cycles %0d and %0d", victim_cycle[0], victim_cycle[1]);
    check(victim_cycle[0] == victim_cycle[1], "bank burst: the two kill records came in different cycles");

    // Kills, one per cycle, as the CTA unit sends them
    for (int index = 0; index < BurstVictims; index++) begin
      int slot = BurstVictimSlot[index];
      pipe_expect.delete(pipe_key(slot, BurstVictimReg[index] + 1));
      warp_dead[slot] = 1;
      warp_dead[slot^1] = 1;
      kill_cycle[slot] = cycle;
      kill_cycle[slot^1] = cycle;
      kill <= #1 '{valid: 1'b1, cta: cta_t'(warp_cta[slot])};
      @(posedge clk);
    end
    kill <= #1'0;
    drain(2000);
  endtask

  task automatic directed_bank_burst();
    dec_t dec;
    int flipped[int];
    int found[int];
    int first_record;
    int corrected = 0;
    int left;
    int passes = 0;
    setup_warps();

    for (int slot = 0; slot < TrafficWarps; slot++) begin
      for (int register_index = 0; register_index < BurstRegs; register_index++) begin
        dec = base_dec(OpMovi, PipeInt);
        {dec.imm_b, dec.wr_rd} = 2'b11;
        dec.rd = reg_t'(register_index);
        dec.imm = rand_word();
        directed_queue.push_back(make_issue(slot, dec, '1));
        directed_die.push_back(0);
      end
    end
    for (int index = 0; index < BurstVictims; index++) begin
      write_reg(BurstVictimSlot[index], BurstVictimReg[index], 32'h8800_0000 + 32'(index));
    end

    burst_several_banks();
    burst_victims();

    // One bit in a random lane of every row
    for (int slot = 0; slot < TrafficWarps; slot++) begin
      for (int register_index = 0; register_index < BurstRegs; register_index++) begin
        int bank = bank_index(slot, register_index);
        int row = row_index(slot, register_index);
        check(row_is_valid(bank, row), "bank burst: row not written");
        flip_bit(bank, row, rand_range(0, Lanes - 1) * CodeBits + rand_range(0, CodeBits - 1));
        flipped[bank*256+row] = 1;
      end
    end

    // Three-source reads of every register
    for (int group = 0; group < BurstRegs / 3; group++) begin
      for (int slot = 0; slot < TrafficWarps; slot++) begin
        dec = base_dec(OpFfma, PipeFma);
        {dec.use_ra, dec.use_rb, dec.use_rc, dec.wr_rd} = 4'b1111;
        dec.ra = reg_t'(3 * group);
        dec.rb = reg_t'(3 * group + 1);
        dec.rc = reg_t'(3 * group + 2);
        dec.rd = reg_t'(40 + group);
        directed_queue.push_back(make_issue(slot, dec, '1));
        directed_die.push_back(0);
      end
    end

    first_record = record_log.size();
    while (directed_queue.size() != 0) @(posedge clk);
    drain(4000);

    for (int index = first_record; index < record_log.size(); index++) begin
      err_evt_t record = record_log[index];
      int key = int'(record.rec.addr);
      if (record.rec.cls == ErrRfCorrected) begin
        corrected++;
        check(flipped.exists(key), $sformatf("bank burst: corrected record of row %0h", key));
        found[key] = found.exists(key) ? found[key] + 1 : 1;
      end else begin
        check(0, $sformatf("bank burst: record of class %0d for row %0h", record.rec.cls, key));
      end
    end
    check(corrected == flipped.size(), $sformatf(
          "bank burst: %0d corrected records for %0d flipped rows", corrected, flipped.size()));
    check(found.size() == flipped.size(), "bank burst: flipped rows without a record");
    foreach (found[key]) check(found[key] == 1, $sformatf("bank burst: row %0h reported twice", key));

    // No scrub is dropped, so once the burst has read every row and the
    // slice is idle, the arrays hold no upset
    begin_case("bank_burst_one_pass");
    left = dirty_codewords();
    check(left == 0, $sformatf(
          "bank burst: %0d upsets left in the arrays after one read of every row", left));
    end_case();

    // Read passes until the arrays are clean, for the cases that follow
    while (passes < BurstPasses && dirty_codewords() != 0) begin
      read_sweep();
      drain(4000);
      passes++;
    end
    $display("bank burst: %0d upsets left after the burst, %0d read passes to clear them", left, passes);
    check(dirty_codewords() == 0, "bank burst: upsets left after the read passes");
  endtask

  // Bounds of the Interface document (Scrubbing) and of the bank arbiter's
  // read aging. A bank command follows its grant by a cycle, so the read
  // bounds, which count to the grant, get one cycle more here.
  localparam int ScrubQueueDepth = 4;
  localparam int ScrubQueuedBound = 83;
  localparam int HeldDispatchBound = 484;
  localparam int HeldScrubBound = 564;
  localparam int OldestReadBound = 10 + 1;
  localparam int ThirdSourceBound = 32 + 1;

  // Bank commands of one watched bank, by row, and pipe dispatches by slot and
  // destination, in cycles of this block's own count. A read waits from the
  // first cycle in which a collector shows its source pending.
  int watch_bank = -1;
  int watch_clock = 0;
  int pending_at[int];
  int read_at[int];
  int oldest_at[int];
  int scrub_at[int];
  int commit_at[int];
  int dispatch_at[int];
  int read_order[$];
  int last_read_at;
  int partial_commits;

  task automatic watch_start(int bank);
    pending_at.delete();
    read_at.delete();
    oldest_at.delete();
    scrub_at.delete();
    commit_at.delete();
    dispatch_at.delete();
    read_order.delete();
    last_read_at = -1;
    partial_commits = 0;
    watch_bank = bank;
  endtask

  always @(posedge clk) begin
    if (rst_ni && watch_bank >= 0) begin
      for (int coll = 0; coll < 8; coll++) begin
        if (!coll_src[coll].busy) continue;
        for (int k = 0; k < 3; k++) begin
          int row;
          if (!coll_src[coll].pending[k]) continue;
          if (bank_index(coll_src[coll].slot, coll_src[coll].src[k]) != watch_bank) continue;
          row = row_index(coll_src[coll].slot, coll_src[coll].src[k]);
          if (!pending_at.exists(row)) pending_at[row] = watch_clock;
        end
      end
      if (rf_cmd[watch_bank].op == RfRead && !read_at.exists(rf_cmd[watch_bank].row)) begin
        read_at[int'(rf_cmd[watch_bank].row)] = watch_clock;
        oldest_at[int'(rf_cmd[watch_bank].row)] = last_read_at;
        read_order.push_back(int'(rf_cmd[watch_bank].row));
      end
      if (rf_cmd[watch_bank].op == RfRead && pending_at.exists(rf_cmd[watch_bank].row)) begin
        last_read_at = watch_clock;
      end
      if (rf_cmd[watch_bank].op == RfScrub && !scrub_at.exists(rf_cmd[watch_bank].row)) begin
        scrub_at[int'(rf_cmd[watch_bank].row)] = watch_clock;
      end
      if (wr_obs[watch_bank].valid && wr_obs[watch_bank].mask != '1) partial_commits++;
      if (wr_obs[watch_bank].valid && !commit_at.exists(pipe_key(wr_obs[watch_bank].slot, wr_obs[watch_bank].rd)))
      begin
        commit_at[pipe_key(wr_obs[watch_bank].slot, wr_obs[watch_bank].rd)] = watch_clock;
      end
      if (int_req.valid && !dispatch_at.exists(pipe_key(int_req.slot, int_req.rd))) begin
        dispatch_at[pipe_key(int_req.slot, int_req.rd)] = watch_clock;
      end
      if (fma_req.valid && !dispatch_at.exists(pipe_key(fma_req.slot, fma_req.rd))) begin
        dispatch_at[pipe_key(fma_req.slot, fma_req.rd)] = watch_clock;
      end
    end
    watch_clock++;
  end

  // Partial LSU writes of one warp, spread over its registers from r48 on in
  // one bank
  task automatic queue_partial_writes(int writer, int bank, int count, word_t data_base);
    int targets[$];
    for (int register_index = 48; register_index < NumRegs; register_index++) begin
      if (bank_index(writer, register_index) == bank) targets.push_back(register_index);
    end
    for (int index = 0; index < count; index++) begin
      piece_t piece;
      int target = targets[index%targets.size()];
      reg_pending[writer][target] = 1;
      piece.wb = '0;
      piece.wb.valid = 1'b1;
      piece.wb.slot = slot_t'(writer);
      piece.wb.cta = cta_t'(warp_cta[writer]);
      piece.wb.rd = reg_t'(target);
      piece.wb.mask = (index % 2 == 0) ? 8'hc3 : 8'h18;
      piece.wb.sb_clear = 1'b1;
      for (int lane = 0; lane < Lanes; lane++) piece.wb.data[lane] = data_base + 32'(index * 16 + lane);
      piece.ready_cycle = 0;
      lsu_pieces.push_back(piece);
    end
  endtask

  // Writes the registers, then flips one bit in a random lane of each
  task automatic plant_upsets(int slot, int registers[$], word_t data_base);
    foreach (registers[index]) write_reg(slot, registers[index], data_base + 32'(registers[index]));
    foreach (registers[index]) begin
      flip_bit(bank_index(slot, registers[index]), row_index(slot, registers[index]),
               rand_range(0, Lanes - 1) * CodeBits + rand_range(0, CodeBits - 1));
    end
  endtask

  function automatic issue_t read_one(int slot, int source, int destination);
    dec_t dec = base_dec(OpAdd, PipeInt);
    {dec.use_ra, dec.imm_b, dec.wr_rd} = 3'b111;
    dec.ra = reg_t'(source);
    dec.rd = reg_t'(destination);
    dec.imm = 32'd1;
    return make_issue(slot, dec, '1);
  endfunction

  function automatic int clean_rows(int slot, int registers[$], word_t data_base);
    int clean = 0;
    foreach (registers[index]) begin
      code_row_t stored = ram_row(bank_index(slot, registers[index]), row_index(slot, registers[index]));
      bit good = 1;
      for (int lane = 0; lane < Lanes; lane++) begin
        if (stored[lane] != secded_encode(data_base + 32'(registers[index]))) good = 0;
      end
      clean += int'(good);
    end
    return clean;
  endfunction

  // Reads the registers again until their rows are clean, so that a case
  // that fails leaves no upset behind for the checks that follow
  task automatic reread_until_clean(int slot, int registers[$], word_t data_base, int destination);
    for (int pass = 0; pass < 16 && clean_rows(slot, registers, data_base) != registers.size(); pass++) begin
      foreach (registers[index]) begin
        directed_queue.push_back(read_one(slot, registers[index], destination));
        directed_die.push_back(0);
      end
      drain(4000);
    end
    check(clean_rows(slot, registers, data_base) == registers.size(),
          $sformatf("upsets of warp %0d left after the read passes", slot));
  endtask

  // Bank 1 reads of warp 4 with single-bit upsets, more than its scrub queue
  // holds, while partial LSU writes of warp 5 keep the bank busy. The last
  // corrected read (of r9) is held for its scrub, and a later MOVI writes r9
  // meanwhile. The held instruction must dispatch the corrected old value,
  // and the row must end with the MOVI's value.
  task automatic directed_held_scrub_write();
    localparam int Slot = 4;
    localparam int Bank = 1;
    localparam int Register = 9;
    localparam int Destination = 11;
    localparam word_t Old = 32'h0900_0000;
    localparam word_t New = 32'h0999_0009;
    int fill[$] = '{25, 29, 33, 37, 49, 53, 57, 61, 1, 5};
    int fill_destination[$] = '{3, 7, 19, 23, 27, 31, 35, 39, 51, 55};
    int all[$];
    int corrected_before;
    int row = row_index(Slot, Register);
    int held_key = pipe_key(Slot, Destination);
    int write_key = pipe_key(Slot, Register);
    dec_t dec;
    code_row_t stored;

    begin_case("held_scrub_write");
    all = fill;
    all.push_back(Register);
    foreach (all[index]) check(bank_index(Slot, all[index]) == Bank, "held scrub write: register outside bank 1");
    plant_upsets(Slot, fill, 32'h2500_0000);
    write_reg(Slot, Register, Old);
    flip_bit(Bank, row, 6 * CodeBits + 13);
    corrected_before = count_corrected;

    watch_start(Bank);
    queue_partial_writes(Slot + 1, Bank, 60, 32'h5100_0000);
    foreach (fill[index]) begin
      directed_queue.push_back(read_one(Slot, fill[index], fill_destination[index]));
      directed_die.push_back(0);
    end
    directed_queue.push_back(read_one(Slot, Register, Destination));
    directed_die.push_back(0);
    dec = base_dec(OpMovi, PipeInt);
    {dec.imm_b, dec.wr_rd} = 2'b11;
    dec.rd = reg_t'(Register);
    dec.imm = New;
    directed_queue.push_back(make_issue(Slot, dec, '1));
    directed_die.push_back(0);
    directed_queue.push_back(read_one(Slot, Register, Destination + 4));
    directed_die.push_back(0);

    for (int step = 0; step < 3000 && !dispatch_at.exists(held_key); step++) begin
      @(posedge clk);
      if (int_req.valid && int'(int_req.slot) == Slot && int'(int_req.rd) == Destination) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          check(int_req.a[lane] == Old, $sformatf(
                "held scrub write: lane %0d of r9 dispatched as %h, expected the old %h",
                lane, int_req.a[lane], Old));
        end
      end
    end
    drain(4000);
    watch_bank = -1;

    check(read_at.exists(row) && dispatch_at.exists(held_key) && commit_at.exists(write_key),
          "held scrub write: read, dispatch or later write not seen");
    if (read_at.exists(row) && dispatch_at.exists(held_key) && commit_at.exists(write_key)) begin
      $display("held scrub write: r9 read at %0d, MOVI of r9 committed at %0d, reader dispatched at %0d, %0d partial writes",
               read_at[row] - read_at[read_order[0]], commit_at[write_key] - read_at[read_order[0]],
               dispatch_at[held_key] - read_at[read_order[0]], partial_commits);
      check(commit_at[write_key] < dispatch_at[held_key],
            "held scrub write: the reader of r9 dispatched before the later MOVI landed");
    end
    check(count_corrected == corrected_before + all.size(), $sformatf(
          "held scrub write: %0d corrected records for %0d upset rows", count_corrected - corrected_before,
          all.size()));
    check(clean_rows(Slot, fill, 32'h2500_0000) == fill.size(),
          "held scrub write: upset rows not clean after the drain");
    stored = ram_row(Bank, row);
    for (int lane = 0; lane < Lanes; lane++) begin
      check(stored[lane] == secded_encode(New) && shadow[Slot][Register][lane] == New, $sformatf(
            "held scrub write: lane %0d of r9 holds %h, expected the MOVI's value", lane, stored[lane]));
    end
    end_case();
    reread_until_clean(Slot, fill, 32'h2500_0000, fill_destination[0]);
  endtask

  // Partial writes of warp 5 beside corrected reads of warp 6 that overflow the scrub
  // queue, plain reads of warp 7, and then a three-source read of warp 7 with
  // every source in the bank. Every wait is held to its bound.
  task automatic directed_held_scrub_bounds();
    localparam int Bank = 1;
    localparam int Corrected = 6;
    localparam int Plain = 7;
    int upset[$] = '{3, 7, 11, 15, 19, 23, 27, 31, 35, 39};
    int plain[$] = '{2, 6, 10, 14, 18, 22};
    int three[3] = '{26, 30, 34};
    int corrected_before;
    int waited;
    int worst_queued = 0;
    int worst_held = 0;
    int worst_dispatch = 0;
    int worst_read = 0;
    int third_wait;
    int first_pending;
    int last_command;
    dec_t dec;

    begin_case("held_scrub_bounds");
    foreach (upset[index]) check(bank_index(Corrected, upset[index]) == Bank, "scrub bounds: upset row outside bank 1");
    foreach (plain[index]) check(bank_index(Plain, plain[index]) == Bank, "scrub bounds: plain read outside bank 1");
    foreach (three[index]) check(bank_index(Plain, three[index]) == Bank, "scrub bounds: source outside bank 1");
    plant_upsets(Corrected, upset, 32'h3300_0000);
    foreach (plain[index]) write_reg(Plain, plain[index], 32'h7700_0000 + 32'(plain[index]));
    foreach (three[index]) write_reg(Plain, three[index], 32'h7700_0000 + 32'(three[index]));
    corrected_before = count_corrected;

    watch_start(Bank);
    queue_partial_writes(5, Bank, 80, 32'h6100_0000);
    foreach (upset[index]) begin
      directed_queue.push_back(read_one(Corrected, upset[index], 1 + 4 * index));
      directed_die.push_back(0);
    end
    foreach (plain[index]) begin
      directed_queue.push_back(read_one(Plain, plain[index], 3 + 4 * index));
      directed_die.push_back(0);
    end
    waited = 0;
    while ((directed_queue.size() != 0 || pipe_expect.size() != 0) && waited < 2000) begin
      bit plain_left = 0;
      foreach (plain[index]) if (pipe_expect.exists(pipe_key(Plain, 3 + 4 * index))) plain_left = 1;
      if (directed_queue.size() == 0 && !plain_left) break;
      @(posedge clk);
      waited++;
    end
    check(waited < 2000, "scrub bounds: plain reads did not dispatch");
    check(coll_busy_slots[Corrected], "scrub bounds: no corrected read still held when the three-source read issues");

    dec = base_dec(OpFfma, PipeFma);
    {dec.use_ra, dec.use_rb, dec.use_rc, dec.wr_rd} = 4'b1111;
    dec.ra = reg_t'(three[0]);
    dec.rb = reg_t'(three[1]);
    dec.rc = reg_t'(three[2]);
    dec.rd = 36;
    directed_queue.push_back(make_issue(Plain, dec, '1));
    directed_die.push_back(0);
    drain(4000);
    watch_bank = -1;

    // Scrubs and held dispatches
    foreach (upset[index]) begin
      int row = row_index(Corrected, upset[index]);
      int key = pipe_key(Corrected, 1 + 4 * index);
      int position = 0;
      if (!read_at.exists(row) || !scrub_at.exists(row) || !dispatch_at.exists(key)) begin
        check(0, $sformatf("scrub bounds: read, scrub or dispatch of r%0d not seen", upset[index]));
        continue;
      end
      foreach (upset[other]) begin
        int other_row = row_index(Corrected, upset[other]);
        if (read_at.exists(other_row) && read_at[other_row] < read_at[row]) position++;
      end
      if (position < ScrubQueueDepth) begin
        if (scrub_at[row] - read_at[row] > worst_queued) worst_queued = scrub_at[row] - read_at[row];
        check(scrub_at[row] - read_at[row] <= ScrubQueuedBound, $sformatf(
              "scrub bounds: r%0d scrubbed %0d cycles after its read, queued at once", upset[index],
              scrub_at[row] - read_at[row]));
      end
      if (scrub_at[row] - read_at[row] > worst_held) worst_held = scrub_at[row] - read_at[row];
      if (dispatch_at[key] - read_at[row] > worst_dispatch) worst_dispatch = dispatch_at[key] - read_at[row];
      check(scrub_at[row] - read_at[row] <= HeldScrubBound, $sformatf(
            "scrub bounds: r%0d scrubbed %0d cycles after its read", upset[index], scrub_at[row] - read_at[row]));
      check(dispatch_at[key] - read_at[row] <= HeldDispatchBound, $sformatf(
            "scrub bounds: r%0d dispatched %0d cycles after its read", upset[index],
            dispatch_at[key] - read_at[row]));
    end

    // Reads, each from the cycle in which it became the bank's oldest
    foreach (read_at[row]) begin
      int since;
      if (!pending_at.exists(row)) continue;
      since = pending_at[row] > oldest_at[row] ? pending_at[row] : oldest_at[row];
      if (read_at[row] - since > worst_read) worst_read = read_at[row] - since;
      check(read_at[row] - since <= OldestReadBound, $sformatf(
            "scrub bounds: read of bank row %0d waited %0d cycles as the oldest", row, read_at[row] - since));
    end
    first_pending = -1;
    last_command = -1;
    foreach (three[index]) begin
      int row = row_index(Plain, three[index]);
      if (!pending_at.exists(row) || !read_at.exists(row)) begin
        check(0, $sformatf("scrub bounds: source r%0d of the three-source read not seen", three[index]));
        continue;
      end
      if (first_pending < 0 || pending_at[row] < first_pending) first_pending = pending_at[row];
      if (read_at[row] > last_command) last_command = read_at[row];
    end
    third_wait = last_command - first_pending;
    check(third_wait <= ThirdSourceBound, $sformatf(
          "scrub bounds: third same-bank source read %0d cycles after the first was pending", third_wait));
    $display("scrub bounds: worst waits %0d (queued scrub), %0d (any scrub), %0d (held dispatch), %0d (oldest read), %0d (third source), %0d partial writes",
             worst_queued, worst_held, worst_dispatch, worst_read, third_wait, partial_commits);
    check(count_corrected == corrected_before + upset.size(), $sformatf(
          "scrub bounds: %0d corrected records for %0d upset rows", count_corrected - corrected_before,
          upset.size()));
    check(clean_rows(Corrected, upset, 32'h3300_0000) == upset.size(),
          "scrub bounds: upset rows not clean after the drain");
    end_case();
    reread_until_clean(Corrected, upset, 32'h3300_0000, 1);
  endtask

  // Reset in mid-traffic. Everything in flight is gone, every row reads as
  // zero again, and an instruction waits at the issue port in the first
  // cycle after the reset.
  task automatic reset_mid_traffic();
    dec_t   dec;
    issue_t first;
    phase = PhaseRandom;
    wait_cycles(400);
    rst_ni <= #1 1'b0;
    wait_cycles(3);
    phase = PhaseDirected;
    pipe_expect.delete();
    ord_expect.delete();
    for (int bank = 0; bank < NumBanks; bank++) bank_expect[bank].delete();
    lsu_pieces.delete();
    directed_queue.delete();
    directed_die.delete();
    for (int index = 0; index < Wheel; index++) begin
      int_wheel[index] = '0;
      fma_wheel[index] = '0;
      sfu_wheel[index] = '0;
    end
    for (int slot = 0; slot < NumWarps; slot++) begin
      ord_inflight[slot] = 0;
      for (int register_index = 0; register_index < NumRegs; register_index++) begin
        shadow[slot][register_index] = '0;
        reg_pending[slot][register_index] = 0;
      end
    end
    last_gnt_slot = -1;
    pending_gnt_slot = -1;
    held_prior = '0;
    held_last = '0;
    queued_last = '0;
    ord_count_last = 0;
    sfu_free_cycle = 0;
    issue <= #1'0;
    ord_gnt <= #1'0;
    int_wb <= #1'0;
    fma_wb <= #1'0;
    sfu_wb <= #1'0;
    lsu_wb <= #1'0;
    sfu_ready <= #1 1'b0;

    // Slot 0 keeps row base 0 through the reset, so its rows read as zero
    dec = base_dec(OpAdd, PipeInt);
    {dec.use_ra, dec.use_rb, dec.wr_rd} = 3'b111;
    dec.ra = 4;
    dec.rb = 9;
    dec.rd = 5;
    first = make_issue(0, dec, '1);
    directed_queue.push_back(first);
    directed_die.push_back(0);
    rst_ni <= #1 1'b1;
    issue  <= #1 first;
    drain(1000);
    check(!reg_pending[0][5], "reset: first instruction after reset did not complete");
    for (int lane = 0; lane < Lanes; lane++) begin
      check(shadow[0][5][lane] == mix(OpAdd, '0, '0, '0, lane), "reset: rows did not read as zero");
    end
    setup_warps();
  endtask

  initial begin
    issue = '0;
    warp_init = '0;
    kill = '0;
    ord_gnt = '0;
    int_wb = '0;
    fma_wb = '0;
    sfu_wb = '0;
    lsu_wb = '0;
    sfu_ready = 1'b0;
    rf_clear = '0;
    cta_info = '0;
    for (int index = 0; index < Wheel; index++) begin
      int_wheel[index] = '0;
      fma_wheel[index] = '0;
      sfu_wheel[index] = '0;
    end
    for (int bank = 0; bank < NumBanks; bank++) bank_idle[bank] = 0;
    read_known_failing();
    wait_cycles(3);
    rst_ni = 1'b1;

    // Nothing was written since reset, so every row reads as invalid
    wait_cycles(3);
    check_rows_invalid("after reset");
    setup_warps();

    // Random traffic with single-bit upsets
    phase = PhaseRandom;
    wait_cycles(RandomCycles);
    phase = PhaseIdle;
    drain(4000);
    $display(
        "random: %0d issued, %0d dispatched, %0d ordered, %0d LSU pieces, %0d commits (%0d partial)",
        count_issue, count_dispatch, count_ordered, count_lsu, count_commit, count_partial);
    reset_mid_traffic();
    phase = PhaseRandom;
    wait_cycles(2000);
    phase = PhaseIdle;
    drain(4000);
    $display("random: %0d upsets injected, %0d corrected records, %0d scrubs granted",
             count_injected, count_corrected, scrub_writes);
    check(count_uncorrected == 0 && count_unconsumed == 0 && kill_seen == '0,
          "random traffic raised an uncorrectable error");

    // Three-source FMA stream over spread registers
    phase = PhaseStream;
    wait_cycles(StreamCycles);
    phase = PhaseIdle;
    drain(4000);
    $display("stream: %0d FMA issued in %0d cycles, %0d stall cycles (%0.2f%% of cycles)",
             stream_issue, stream_cycles, stream_stall, 100.0 * stream_stall / stream_cycles);
    check(stream_stall * 100 <= StallLimitPercent * stream_cycles,
          "stream: collector stalls above 5%");

    // Writes aimed at one bank, with its reads in the way
    phase = PhaseFill;
    wait_cycles(FillCycles);
    phase = PhaseIdle;
    drain(4000);
    $display("fill: bank 0 write queue peaked at %0d entries, full in %0d cycles", fill_peak, fill_full);
    check(fill_full != 0, "fill: bank 0 write queue never full");

    // Directed corner cases
    phase = PhaseDirected;
    directed_same_bank();
    directed_same_bank_scrub();
    directed_partial_vs_scrub(2);
    directed_partial_vs_scrub(5);
    directed_single_double();
    directed_poison_ordered();
    directed_dead_writes();
    directed_dead_ordered();
    directed_kill();
    directed_idle_scrub();
    directed_bank_burst();
    directed_held_scrub_write();
    directed_held_scrub_bounds();

    // Read everything back and compare the arrays
    read_sweep();
    drain(4000);
    wait_cycles(200);
    check(pipe_expect.size() == 0 && ord_expect.size() == 0,
          "instructions issued but never dispatched");
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int index = bank_expect[bank].size() - 1; index >= 0; index--) begin
        if (warp_dead[bank_expect[bank][index].slot]) begin
          bank_expect[bank].delete(index);
          count_dropped++;
        end
      end
      check(bank_expect[bank].size() == 0, $sformatf("bank %0d lost writes", bank));
    end
    check_arrays(2, 30);

    foreach (known_cases[name]) begin
      check(cases_run.exists(name), $sformatf("known failure %s is a case of tb_collector", name));
    end
    $display("%0d passed, %0d failed, %0d known failures", passed, failed, known_failed);
    $finish;
  end

  // Cycle watchdog. A normal run takes about 25,000 cycles, so a run past the
  // limit has hung, for example in a wait for a scrub or a grant.
  localparam int CycleLimit = 200_000;
  int watchdog_cycles = 0;

  always @(posedge clk) begin
    watchdog_cycles++;
    if (watchdog_cycles > CycleLimit) begin
      $display("watchdog: no finish after %0d cycles", CycleLimit);
      $display("%0d passed, %0d failed, %0d known failures", passed, failed + 1, known_failed);
      $fatal(1, "watchdog");
    end
  end

endmodule
