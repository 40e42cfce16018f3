// Unit testbench of gsc_diverge against a model of the split and merge rules
`timescale 1ns / 1ps

module tb_diverge;
  import gsc_pkg::*;
  import gsc_diverge_pkg::*;

  localparam gsc_cfg_t TbCfg = '{
      num_slices: 2,
      warps_per_slice: 4,
      num_cta_slots: 16,
      rf_rows: 256,
      num_collectors: 8,
      smem_bytes: 65536,
      l1_sets: 64,
      l1_ways: 4,
      num_mshrs: 64,
      icache_sets: 32,
      icache_ways: 4,
      max_writes: 32,
      watchdog_reset: 4096
  };

  localparam int NumSlices = 2;
  localparam int NumSlots = 4;
  localparam int NumWarps = NumSlices * NumSlots;
  localparam int NumThreads = NumWarps * 8;
  localparam pc_t BasePc = 32'h0000_1000;

  // Instruction kinds and how a branch picks its lanes
  localparam int KindAlu = 0;
  localparam int KindBra = 1;
  localparam int KindBar = 2;
  localparam int KindExit = 3;

  localparam int DecideRandom = 0;
  localparam int DecideLoop = 1;
  localparam int DecideAlways = 2;
  localparam int DecideLaneBit = 3;  // plus the bit number

  localparam int StateReady = 0;
  localparam int StateCtrl = 1;
  localparam int StateBar = 2;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk = ~clk;

  warp_init_t                 warp_init;
  kill_t                      kill;
  fetch_adv_t                 adv;
  ord_group_t                 ord;
  kill_t                      bar_release;
  fault_t     [          1:0] fault;
  fetch_ctx_t [ MaxWarps-1:0] ctx;
  exit_evt_t  [MaxSlices-1:0] exit_evt;
  warp_vec_t                  warp_live;
  warp_vec_t                  warp_blocked;
  err_evt_t   [MaxSlices-1:0] err;
  logic       [  MaxCtas-1:0] kill_req;
  br_res_t    [MaxSlices-1:0] br_res;
  warp_vec_t                  event_busy;
  logic       [MaxSlices-1:0] event_credit;
  logic       [MaxSlices-1:0][2:0] event_entries;

  warp_vec_t                  gang_joined = '0;
  warp_vec_t                  gang_hold = '0;
  gang_e      [ MaxWarps-1:0] gang_width = '0;
  warp_vec_t                  ibuf_empty = '1;
  warp_vec_t                  warp_busy = '0;
  lsplit_res_t                lsplit = '0;

  // Unpacked views keep the testbench's variable indices off the wide buses
  fetch_ctx_t                 ctx_u            [ MaxWarps];
  logic                       ord_valid;
  slot_t                      ord_slot;
  smask_t                     ord_grp;
  ord_lane_t                  lane_u           [MaxSlices];

  for (genvar g = 0; g < MaxWarps; g++) begin : g_ctx
    assign ctx_u[g] = ctx[g];
  end

  // Every branch, barrier or exit group holds an event credit of its slices
  logic ord_credit;

  always_comb begin
    ord_credit = 1'b0;
    for (int s = 0; s < MaxSlices; s++) begin
      if (ord_valid && ord_grp[s] && lane_u[s].valid &&
          lane_u[s].dec.op inside {OpBra, OpBar, OpExit}) begin
        ord_credit = 1'b1;
      end
    end
  end

  assign ord = '{
          valid: ord_valid,
          credit: ord_credit,
          slot: ord_slot,
          group: ord_grp,
          lane: {lane_u[3], lane_u[2], lane_u[1], lane_u[0]}
      };

  gsc_diverge #(
      .Cfg(TbCfg)
  ) dut (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .warp_init_i   (warp_init),
      .kill_i        (kill),
      .adv_i         (adv),
      .ord_i         (ord),
      .bar_release_i (bar_release),
      .fault_i       (fault),
      .ctx_o         (ctx),
      .exit_o        (exit_evt),
      .warp_live_o   (warp_live),
      .warp_blocked_o(warp_blocked),
      .err_o         (err),
      .kill_req_o    (kill_req),
      .event_busy_o  (event_busy),
      .event_credit_o(event_credit),
      .event_entries_o(event_entries),
      .gang_joined_i (gang_joined),
      .gang_hold_i   (gang_hold),
      .gang_width_i  (gang_width),
      .br_res_o      (br_res),
      .ibuf_empty_i  (ibuf_empty),
      .warp_busy_i   (warp_busy),
      .lsplit_i      (lsplit)
  );

  // Results
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  bit ecc_expected = 1'b0;
  bit early_window = 1'b0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Fixed-seed generator
  logic [31:0] rng_state = 32'h2545_f491;

  function automatic int rand_below(int n);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return int'(rng_state % n);
  endfunction

  // ---------------------------------------------------------------------------
  // Program
  // ---------------------------------------------------------------------------

  int prog_kind  [$];
  int prog_cond  [$];
  int prog_target[$];
  int prog_reconv[$];
  int prog_decide[$];
  int final_exit;

  function automatic int emit(int kind, int cond, int target, int reconv, int decide);
    prog_kind.push_back(kind);
    prog_cond.push_back(cond);
    prog_target.push_back(target);
    prog_reconv.push_back(reconv);
    prog_decide.push_back(decide);
    return prog_kind.size() - 1;
  endfunction

  function automatic void clear_program();
    prog_kind.delete();
    prog_cond.delete();
    prog_target.delete();
    prog_reconv.delete();
    prog_decide.delete();
  endfunction

  // Structured random code: blocks of ALU, if/else, loops, conditional exits
  // and, at the top level only, barriers. Built with an explicit stack.
  function automatic void gen_random(bit with_bar, bit with_exit);
    int open_kind[$];
    int open_at[$];
    int open_patch[$];
    int open_left[$];
    int depth;
    int choice;
    int at;
    int jump;
    void'(emit(KindAlu, 0, 0, 0, 0));
    open_kind.push_back(0);
    open_at.push_back(0);
    open_patch.push_back(0);
    open_left.push_back(3 + rand_below(4));
    while (open_kind.size() > 0) begin
      depth = open_kind.size() - 1;
      if (open_left[depth] == 0) begin
        // close the innermost block
        case (open_kind[depth])
          1: begin  // then part done: jump over the else part
            jump = emit(KindBra, int'(CondAlways), 0, 0, DecideAlways);
            prog_target[open_at[depth]] = prog_kind.size();
            open_kind[depth] = 2;
            open_patch[depth] = jump;
            open_left[depth] = rand_below(3);
            continue;
          end
          2: begin  // else part done
            prog_target[open_patch[depth]] = prog_kind.size();
            prog_reconv[open_patch[depth]] = prog_kind.size();
            prog_reconv[open_at[depth]]    = prog_kind.size();
          end
          3: begin  // loop body done
            void'(
                emit(KindBra, int'(CondNonzero), open_at[depth], prog_kind.size() + 1, DecideLoop));
          end
          default: ;
        endcase
        void'(open_kind.pop_back());
        void'(open_at.pop_back());
        void'(open_patch.pop_back());
        void'(open_left.pop_back());
        continue;
      end
      open_left[depth]--;
      choice = rand_below(10);
      if (choice < 3 || depth >= 3) begin
        void'(emit(KindAlu, 0, 0, 0, 0));
      end else if (choice < 6) begin
        at = emit(KindBra, (rand_below(2) == 0) ? int'(CondNonzero) : int'(CondZero), 0, 0,
                  DecideRandom);
        open_kind.push_back(1);
        open_at.push_back(at);
        open_patch.push_back(0);
        open_left.push_back(1 + rand_below(3));
      end else if (choice < 8) begin
        open_kind.push_back(3);
        open_at.push_back(prog_kind.size());
        open_patch.push_back(0);
        open_left.push_back(1 + rand_below(3));
      end else if (choice < 9 && with_exit) begin
        at = prog_kind.size();
        void'(emit(KindBra, int'(CondNonzero), at + 2, at + 2, DecideRandom));
        void'(emit(KindExit, 0, 0, 0, 0));
      end else if (with_bar && depth == 0) begin
        void'(emit(KindBar, 0, 0, 0, 0));
      end else begin
        void'(emit(KindAlu, 0, 0, 0, 0));
      end
    end
    final_exit = emit(KindExit, 0, 0, 0, 0);
  endfunction

  // Three nested if/else levels on lane bits 0, 1 and 2 give eight splits.
  // The leaves either exit on their own or fall through to a common exit.
  function automatic void gen_leaf(bit leaf_exit);
    void'(emit(KindAlu, 0, 0, 0, 0));
    if (leaf_exit) void'(emit(KindExit, 0, 0, 0, 0));
  endfunction

  function automatic int open_if(int bit_number);
    return emit(KindBra, int'(CondNonzero), 0, 0, DecideLaneBit + bit_number);
  endfunction

  function automatic int open_else(int branch);
    int jump = emit(KindBra, int'(CondAlways), 0, 0, DecideAlways);
    prog_target[branch] = prog_kind.size();
    return jump;
  endfunction

  function automatic void close_if(int branch, int jump);
    prog_target[jump]   = prog_kind.size();
    prog_reconv[jump]   = prog_kind.size();
    prog_reconv[branch] = prog_kind.size();
  endfunction

  function automatic void gen_level2(bit leaf_exit);
    int branch = open_if(2);
    int jump;
    gen_leaf(leaf_exit);
    jump = open_else(branch);
    gen_leaf(leaf_exit);
    close_if(branch, jump);
  endfunction

  function automatic void gen_level1(bit leaf_exit);
    int branch = open_if(1);
    int jump;
    gen_level2(leaf_exit);
    jump = open_else(branch);
    gen_level2(leaf_exit);
    close_if(branch, jump);
  endfunction

  function automatic void gen_eight(bit leaf_exit);
    int branch = open_if(0);
    int jump;
    gen_level1(leaf_exit);
    jump = open_else(branch);
    gen_level1(leaf_exit);
    close_if(branch, jump);
    final_exit = emit(KindExit, 0, 0, 0, 0);
  endfunction

  // Straight code around two barriers with a divergent if/else between them
  function automatic void gen_barrier();
    int br;
    int jump;
    void'(emit(KindAlu, 0, 0, 0, 0));
    br = emit(KindBra, int'(CondNonzero), 0, 0, DecideRandom);
    void'(emit(KindAlu, 0, 0, 0, 0));
    jump = emit(KindBra, int'(CondAlways), 0, 0, DecideAlways);
    prog_target[br] = prog_kind.size();
    void'(emit(KindAlu, 0, 0, 0, 0));
    prog_target[jump] = prog_kind.size();
    prog_reconv[jump] = prog_kind.size();
    prog_reconv[br]   = prog_kind.size();
    void'(emit(KindBar, 0, 0, 0, 0));
    void'(emit(KindAlu, 0, 0, 0, 0));
    void'(emit(KindBar, 0, 0, 0, 0));
    final_exit = emit(KindExit, 0, 0, 0, 0);
  endfunction

  // Exits on one side of an if/else and a barrier at the end of the other,
  // so the barrier's next PC is the merge point
  function automatic void gen_barrier_exit();
    int br;
    int jump;
    void'(emit(KindAlu, 0, 0, 0, 0));
    br = emit(KindBra, int'(CondZero), 0, 0, DecideRandom);
    void'(emit(KindExit, 0, 0, 0, 0));
    jump = emit(KindBra, int'(CondAlways), 0, 0, DecideAlways);
    prog_target[br] = prog_kind.size();
    void'(emit(KindAlu, 0, 0, 0, 0));
    void'(emit(KindBar, 0, 0, 0, 0));
    prog_target[jump] = prog_kind.size();
    prog_reconv[jump] = prog_kind.size();
    prog_reconv[br]   = prog_kind.size();
    void'(emit(KindAlu, 0, 0, 0, 0));
    void'(emit(KindBar, 0, 0, 0, 0));
    final_exit = emit(KindExit, 0, 0, 0, 0);
  endfunction

  function automatic pc_t pc_of(int index);
    return BasePc + pc_t'(index) * 8;
  endfunction

  function automatic int index_of(pc_t pc);
    return int'((pc - BasePc) >> 3);
  endfunction

  // ---------------------------------------------------------------------------
  // Model of one warp's splits and merge points (PCs as instruction indices)
  // ---------------------------------------------------------------------------

  typedef struct {
    bit         valid;
    int         pc;
    logic [7:0] mask;
    int         state;
    int         link;
    int         since;
  } model_split_t;

  typedef struct {
    bit         valid;
    int         reconv;
    logic [7:0] expected;
    logic [7:0] arrived;
    int         outer;
  } model_merge_t;

  model_split_t       msplit     [NumWarps] [16];
  model_merge_t       mmerge     [NumWarps] [16];
  logic         [7:0] mlive      [NumWarps];
  logic         [7:0] minit      [NumWarps];
  bit                 mmerge_en  [NumWarps];
  int                 mcta       [NumWarps];
  bit                 mused      [NumWarps];
  int                 final_count[NumWarps];

  function automatic int m_find(int w, logic [7:0] mask);
    for (int i = 0; i < 16; i++) begin
      if (msplit[w][i].valid && msplit[w][i].mask == mask) return i;
    end
    return -1;
  endfunction

  function automatic void m_add(int w, int pc, logic [7:0] mask, int link);
    for (int i = 0; i < 16; i++) begin
      if (!msplit[w][i].valid) begin
        msplit[w][i] = '{
            valid: 1'b1,
            pc: pc,
            mask: mask,
            state: StateReady,
            link: link,
            since: cycle
        };
        return;
      end
    end
    check(0, "model ran out of splits");
  endfunction

  // A split lands at pc: it parks when pc is its merge point, and a complete
  // merge point turns into a split that may park at the next one out
  function automatic void m_place(int w, int pc, logic [7:0] mask, int link);
    int         cpc = pc;
    logic [7:0] cmask = mask;
    int         clink = link;
    while (cmask != '0) begin
      if (clink >= 0 && cpc == mmerge[w][clink].reconv) begin
        mmerge[w][clink].arrived |= cmask;
        if (mmerge[w][clink].arrived != mmerge[w][clink].expected) return;
        mmerge[w][clink].valid = 1'b0;
        cpc = mmerge[w][clink].reconv;
        cmask = mmerge[w][clink].expected;
        clink = mmerge[w][clink].outer;
      end else begin
        m_add(w, cpc, cmask, clink);
        return;
      end
    end
  endfunction

  function automatic int m_new_merge(int w, int reconv, logic [7:0] expected, int outer);
    for (int j = 0; j < 16; j++) begin
      if (!mmerge[w][j].valid) begin
        mmerge[w][j] = '{
            valid: 1'b1,
            reconv: reconv,
            expected: expected,
            arrived: '0,
            outer: outer
        };
        return j;
      end
    end
    check(0, "model ran out of merge entries");
    return -1;
  endfunction

  function automatic void m_init(int w, int cta, logic [7:0] live, bit merge_en);
    for (int i = 0; i < 16; i++) begin
      msplit[w][i].valid = 1'b0;
      mmerge[w][i].valid = 1'b0;
    end
    mlive[w]       = live;
    minit[w]       = live;
    mmerge_en[w]   = merge_en;
    mcta[w]        = cta;
    mused[w]       = 1'b1;
    final_count[w] = 0;
    m_add(w, 0, live, -1);
  endfunction

  function automatic void m_clear(int w);
    for (int i = 0; i < 16; i++) begin
      msplit[w][i].valid = 1'b0;
      mmerge[w][i].valid = 1'b0;
    end
    mlive[w] = '0;
  endfunction

  function automatic void m_adv(int w, int i, int next_pc, bit ctrl);
    int link = msplit[w][i].link;
    if (!ctrl && link >= 0 && next_pc == mmerge[w][link].reconv) begin
      logic [7:0] mask = msplit[w][i].mask;
      msplit[w][i].valid = 1'b0;
      m_place(w, next_pc, mask, link);
    end else begin
      msplit[w][i].pc    = next_pc;
      msplit[w][i].state = ctrl ? StateCtrl : StateReady;
    end
  endfunction

  function automatic void m_branch(int w, int i, logic [7:0] taken, int target, int reconv);
    logic [7:0] mask = msplit[w][i].mask;
    int         link = msplit[w][i].link;
    int         fall = msplit[w][i].pc;
    logic [7:0] t = mask & taken;
    logic [7:0] f = mask & ~taken;
    int         merge;
    msplit[w][i].valid = 1'b0;
    if (f == '0) begin
      m_place(w, target, t, link);
    end else if (t == '0) begin
      m_place(w, fall, f, link);
    end else if (mmerge_en[w]) begin
      merge = m_new_merge(w, reconv, mask, link);
      m_place(w, target, t, merge);
      m_place(w, fall, f, merge);
    end else begin
      m_place(w, target, t, link);
      m_place(w, fall, f, link);
    end
  endfunction

  function automatic void m_exit(int w, int i);
    logic [7:0] lanes = msplit[w][i].mask;
    bit         again;
    msplit[w][i].valid = 1'b0;
    mlive[w] &= ~lanes;
    for (int j = 0; j < 16; j++) begin
      if (mmerge[w][j].valid) mmerge[w][j].expected &= ~lanes;
    end
    again = 1'b1;
    while (again) begin
      again = 1'b0;
      for (int j = 0; j < 16; j++) begin
        if (mmerge[w][j].valid && mmerge[w][j].arrived == mmerge[w][j].expected) begin
          mmerge[w][j].valid = 1'b0;
          m_place(w, mmerge[w][j].reconv, mmerge[w][j].expected, mmerge[w][j].outer);
          again = 1'b1;
        end
      end
    end
  endfunction

  function automatic int m_ready_count(int w, int except);
    int n = 0;
    for (int i = 0; i < 16; i++) begin
      if (i != except && msplit[w][i].valid && msplit[w][i].state == StateReady) n++;
    end
    return n;
  endfunction

  function automatic logic [7:0] m_bar_lanes(int w);
    logic [7:0] lanes = '0;
    for (int i = 0; i < 16; i++) begin
      if (msplit[w][i].valid && msplit[w][i].state == StateBar) lanes |= msplit[w][i].mask;
    end
    return lanes;
  endfunction

  // ---------------------------------------------------------------------------
  // Stand-ins for fetch, decode, the collectors and the CTA barrier
  // ---------------------------------------------------------------------------

  typedef struct {
    int         due;
    int         w;
    int         split;
    int         pc;
    logic [7:0] mask;
    logic [7:0] taken;
  } ord_event_t;

  ord_event_t ord_queue[$];

  typedef struct {
    int         w;
    logic [7:0] mask;
    bit         halt;
  } exit_expect_t;

  exit_expect_t exits_expected[$];
  exit_expect_t exits_optional[$];  // halts of a CTA killed before their report

  bit decisions[NumThreads][$];
  int trace[NumThreads][$];
  int loop_count[NumThreads];
  bit halted[NumThreads];
  bit dead[NumWarps];
  int bar_count[MaxCtas];
  int release_due[MaxCtas];
  int last_arrival[MaxCtas];
  int early_releases = 0;
  int waits_after_exit = 0;

  // An exit that leaves only a split waiting at the barrier loads that split
  always @(posedge clk) begin
    for (int s = 0; s < NumSlices; s++) begin
      if (dut.load_s[s].valid && dut.load_s[s].waiting &&
          (s == 0 ? dut.g_slice[0].g_table.u_table.w_q.kind :
                    dut.g_slice[1].g_table.u_table.w_q.kind) == EventExit) begin
        waits_after_exit++;
      end
    end
  end
  bit rotate_due[NumWarps];
  logic [7:0] rotate_mask[NumWarps];

  function automatic warp_t warp_of(int w);
    return warp_id(slice_t'(w / NumSlots), slot_t'(w % NumSlots));
  endfunction

  function automatic int live_threads(int cta);
    int n = 0;
    for (int w = 0; w < NumWarps; w++) begin
      if (mused[w] && !dead[w] && mcta[w] == cta) n += $countones(mlive[w]);
    end
    return n;
  endfunction

  function automatic void barrier_check(int cta);
    if (bar_count[cta] > 0 && bar_count[cta] == live_threads(cta) && release_due[cta] < 0) begin
      // An early release lands while the last arrival is still a queued table event
      release_due[cta]  = cycle + 1 + rand_below(10);
      last_arrival[cta] = cycle;
    end
  endfunction

  // Lanes that take a branch, decided here and remembered per thread
  function automatic logic [7:0] decide(int w, int index, logic [7:0] mask);
    logic [7:0] taken = '0;
    for (int l = 0; l < 8; l++) begin
      int thread = w * 8 + l;
      bit take;
      if (!mask[l]) continue;
      case (prog_decide[index])
        DecideAlways: take = 1'b1;
        DecideLoop: begin
          take = (loop_count[thread] < 3) && (rand_below(2) == 0);
          loop_count[thread] = take ? loop_count[thread] + 1 : 0;
        end
        DecideRandom: take = (rand_below(2) == 0);
        default: take = l[prog_decide[index]-DecideLaneBit];
      endcase
      taken[l] = take;
      decisions[thread].push_back(take);
    end
    return taken;
  endfunction

  task automatic drive_idle();
    warp_init = '0;
    kill      = '0;
    adv       = '0;
    ord_valid = 1'b0;
    ord_slot  = '0;
    ord_grp   = '0;
    for (int s = 0; s < MaxSlices; s++) lane_u[s] = '0;
    bar_release = '0;
    fault       = '0;
    lsplit      = '0;
  endtask

  // Fetch one presented split: compare with the model, retire, advance
  task automatic fetch_one();
    int candidates[$];
    int w;
    int i;
    int index;
    int kind;
    fetch_ctx_t c;
    for (int k = 0; k < NumWarps; k++) begin
      if (mused[k] && !dead[k] && ctx_u[warp_of(k)].valid) candidates.push_back(k);
    end
    if (candidates.size() == 0 || rand_below(8) == 0) return;
    w = candidates[rand_below(candidates.size())];
    c = ctx_u[warp_of(w)];
    index = index_of(c.pc);

    // Decode parks a split fetched at its stop PC without issuing anything.
    // The model parked these lanes when their barrier completed.
    if (c.stop_valid && c.pc == c.stop_pc) begin
      i = m_find(w, c.mask[7:0]);
      check(i < 0 || msplit[w][i].pc != index || msplit[w][i].link < 0 ||
            mmerge[w][msplit[w][i].link].reconv != index, $sformatf(
            "warp %0d split %b at its stop PC %h is not parked in the model", w, c.mask[7:0], c.pc));
      rotate_due[w] = 1'b0;
      adv.valid   = 1'b1;
      adv.warp    = warp_of(w);
      adv.split   = c.split;
      adv.next_pc = c.pc;
      adv.ctrl    = 1'b0;
      return;
    end

    i = m_find(w, c.mask[7:0]);
    check(i >= 0, $sformatf("warp %0d presents mask %b that the model lacks", w, c.mask[7:0]));
    if (i < 0) return;
    check(msplit[w][i].state == StateReady && pc_of(msplit[w][i].pc) == c.pc, $sformatf(
          "warp %0d split %b presented at %h, model at %h state %0d",
          w,
          c.mask[7:0],
          c.pc,
          pc_of(
              msplit[w][i].pc
          ),
          msplit[w][i].state
          ));
    check(c.stop_valid == (msplit[w][i].link >= 0) && (!c.stop_valid || c.stop_pc == pc_of(
          mmerge[w][msplit[w][i].link].reconv)), $sformatf(
          "warp %0d split %b stop PC %h", w, c.mask[7:0], c.stop_pc));
    check(c.mask[31:8] == '0 && c.width == GangOne, "lone warp shows a gang mask");

    // After a uniform branch, another ready split goes first
    if (rotate_due[w]) begin
      check(c.mask[7:0] != rotate_mask[w], $sformatf(
            "warp %0d did not rotate to its other ready split", w));
      rotate_due[w] = 1'b0;
    end

    kind = prog_kind[index];
    for (int l = 0; l < 8; l++) begin
      if (c.mask[l]) trace[w*8+l].push_back(index);
    end
    if (index == final_exit) final_count[w]++;

    adv.valid   = 1'b1;
    adv.warp    = warp_of(w);
    adv.split   = c.split;
    adv.next_pc = c.pc + 8;
    adv.ctrl    = (kind != KindAlu);
    m_adv(w, i, index + 1, kind != KindAlu);
    if (kind != KindAlu) begin
      ord_event_t e;
      e.due   = cycle + 1 + rand_below(6);
      e.w     = w;
      e.split = int'(c.split);
      e.pc    = index;
      e.mask  = c.mask[7:0];
      e.taken = (kind == KindBra) ? decide(w, index, c.mask[7:0]) : '0;
      ord_queue.push_back(e);
    end
  endtask

  // One ordered-path group per cycle
  task automatic send_ord();
    ord_event_t e;
    int         found = -1;
    int         i;
    int         kind;
    int         slice;
    for (int k = 0; k < ord_queue.size(); k++) begin
      if (ord_queue[k].due <= cycle) begin
        found = k;
        break;
      end
    end
    if (found < 0) return;
    e = ord_queue[found];
    ord_queue.delete(found);
    if (dead[e.w]) return;
    kind  = prog_kind[e.pc];
    slice = e.w / NumSlots;
    ord_valid = 1'b1;
    ord_slot  = slot_t'(e.w % NumSlots);
    ord_grp   = smask_t'(1 << slice);
    lane_u[slice].valid = 1'b1;
    lane_u[slice].slot  = ord_slot;
    lane_u[slice].split = split_t'(e.split);
    lane_u[slice].cta   = cta_t'(mcta[e.w]);
    lane_u[slice].pc    = pc_of(e.pc);
    lane_u[slice].mask  = e.mask;
    lane_u[slice].dec.pipe = PipeCtrl;
    case (kind)
      KindBra: begin
        logic [15:0] target_offset = 16'(prog_target[e.pc] - e.pc);
        logic [15:0] reconv_offset = 16'(prog_reconv[e.pc] - e.pc);
        lane_u[slice].dec.op  = OpBra;
        lane_u[slice].dec.rb  = reg_t'(prog_cond[e.pc] << 4);
        lane_u[slice].dec.imm = {target_offset, reconv_offset};
        for (int l = 0; l < 8; l++) begin
          bit holds = e.taken[l];
          if (prog_cond[e.pc] == int'(CondZero)) begin
            lane_u[slice].a[l] = holds ? 32'd0 : 32'(1 + rand_below(1000));
          end else begin
            lane_u[slice].a[l] = holds ? 32'(1 + rand_below(1000)) : 32'd0;
          end
        end
      end
      KindBar: lane_u[slice].dec.op = OpBar;
      default: lane_u[slice].dec.op = OpExit;
    endcase

    i = m_find(e.w, e.mask);
    check(i >= 0 && msplit[e.w][i].state == StateCtrl, "resolution for a split that does not wait");
    if (i < 0) return;
    case (kind)
      KindBra: begin
        int others = m_ready_count(e.w, i);
        int after;
        m_branch(e.w, i, e.taken, prog_target[e.pc], prog_reconv[e.pc]);
        after = m_find(e.w, e.mask);
        if (others > 0 && after >= 0 && msplit[e.w][after].state == StateReady) begin
          rotate_due[e.w]  = 1'b1;
          rotate_mask[e.w] = e.mask;
        end
      end
      KindBar: begin
        msplit[e.w][i].state = StateBar;
        bar_count[mcta[e.w]] += $countones(e.mask);
        barrier_check(mcta[e.w]);
      end
      default: begin
        m_exit(e.w, i);
        exits_expected.push_back('{w: e.w, mask: e.mask, halt: 1'b0});
        barrier_check(mcta[e.w]);
      end
    endcase
  endtask

  task automatic send_release();
    for (int cta = 0; cta < MaxCtas; cta++) begin
      if (release_due[cta] >= 0 && release_due[cta] <= cycle) begin
        // every live split of the CTA's warps waits at the barrier now
        for (int w = 0; w < NumWarps; w++) begin
          if (mused[w] && !dead[w] && mcta[w] == cta && mlive[w] != '0) begin
            check(m_bar_lanes(w) == mlive[w] &&
                  (warp_blocked[warp_of(w)] || cycle < last_arrival[cta] + 8), $sformatf(
                  "warp %0d not blocked at a complete barrier", w));
          end
        end
        for (int w = 0; w < NumWarps; w++) begin
          if (mused[w] && !dead[w] && mcta[w] == cta && event_busy[warp_of(w)]) begin
            early_releases++;
            break;
          end
        end
        bar_release.valid = 1'b1;
        bar_release.cta   = cta_t'(cta);
        release_due[cta]  = -1;
        bar_count[cta]    = 0;
        for (int w = 0; w < NumWarps; w++) begin
          if (mused[w] && !dead[w] && mcta[w] == cta) begin
            for (int i = 0; i < 16; i++) begin
              if (msplit[w][i].valid && msplit[w][i].state == StateBar) begin
                msplit[w][i].valid = 1'b0;
                m_place(w, msplit[w][i].pc, msplit[w][i].mask, msplit[w][i].link);
              end
            end
          end
        end
        return;
      end
    end
  endtask

  task automatic send_fault(int w);
    logic [7:0] waiting = m_bar_lanes(w);
    fault[0].valid = 1'b1;
    fault[0].slot  = slot_t'(w % NumSlots);
    fault[0].group = smask_t'(1 << (w / NumSlots));
    fault[0].cta   = cta_t'(mcta[w]);
    exits_expected.push_back('{w: w, mask: mlive[w], halt: 1'b1});
    for (int l = 0; l < 8; l++) begin
      if (mlive[w][l]) halted[w*8+l] = 1'b1;
    end
    bar_count[mcta[w]] -= $countones(waiting);
    m_clear(w);
    dead[w] = 1'b1;
    rotate_due[w] = 1'b0;
    barrier_check(mcta[w]);
  endtask

  task automatic send_kill(int cta);
    kill.valid = 1'b1;
    kill.cta   = cta_t'(cta);
    for (int k = exits_expected.size() - 1; k >= 0; k--) begin
      if (exits_expected[k].halt && mcta[exits_expected[k].w] == cta) begin
        exits_optional.push_back(exits_expected[k]);
        exits_expected.delete(k);
      end
    end
    for (int w = 0; w < NumWarps; w++) begin
      if (mused[w] && mcta[w] == cta) begin
        for (int l = 0; l < 8; l++) begin
          if (mlive[w][l]) halted[w*8+l] = 1'b1;
        end
        m_clear(w);
        dead[w] = 1'b1;
      end
    end
  endtask

  task automatic monitor_exits();
    for (int s = 0; s < NumSlices; s++) begin
      if (exit_evt[s].valid) begin
        int found = -1;
        for (int k = 0; k < exits_expected.size(); k++) begin
          if (warp_of(
                  exits_expected[k].w
              ) == exit_evt[s].warp && exits_expected[k].mask == exit_evt[s].mask &&
                  exits_expected[k].halt == exit_evt[s].halt &&
                  cta_t'(mcta[exits_expected[k].w]) == exit_evt[s].cta) begin
            found = k;
            break;
          end
        end
        if (found < 0) begin
          for (int k = 0; k < exits_optional.size(); k++) begin
            if (warp_of(
                    exits_optional[k].w
                ) == exit_evt[s].warp && exits_optional[k].mask == exit_evt[s].mask &&
                    exit_evt[s].halt) begin
              exits_optional.delete(k);
              found = -2;
              break;
            end
          end
          if (found == -2) continue;
        end
        check(found >= 0, $sformatf(
              "unexpected exit report warp %h mask %b halt %0d",
              exit_evt[s].warp,
              exit_evt[s].mask,
              exit_evt[s].halt
              ));
        if (found >= 0) exits_expected.delete(found);
      end
    end
  endtask

  // Each thread alone through the program with its own branch decisions
  function automatic void check_traces(int w);
    for (int l = 0; l < 8; l++) begin
      int thread = w * 8 + l;
      int pc = 0;
      int step = 0;
      int ref_trace[$];
      int kind;
      bit ok = 1'b1;
      if (!minit[w][l]) begin
        check(trace[thread].size() == 0, $sformatf("thread %0d retired without being live", thread
              ));
        continue;
      end
      while (step < 100000) begin
        ref_trace.push_back(pc);
        kind = prog_kind[pc];
        if (kind == KindExit) break;
        if (kind == KindBra) begin
          if (decisions[thread].size() == 0) break;
          pc = decisions[thread].pop_front() ? prog_target[pc] : pc + 1;
        end else begin
          pc = pc + 1;
        end
        step++;
      end
      if (halted[thread]) begin
        ok = trace[thread].size() <= ref_trace.size();
        for (int k = 0; k < trace[thread].size() && ok; k++) begin
          ok = (trace[thread][k] == ref_trace[k]);
        end
      end else begin
        ok = (trace[thread].size() == ref_trace.size());
        for (int k = 0; k < trace[thread].size() && ok; k++) begin
          ok = (trace[thread][k] == ref_trace[k]);
        end
      end
      check(ok, $sformatf(
            "thread %0d retired %0d instructions off its own path (expected %0d)",
            thread,
            trace[thread].size(),
            ref_trace.size()
            ));
    end
  endfunction

  // Every entry of the divergence unit returns its credit
  int entries_made[MaxSlices];
  int credits_back[MaxSlices];

  always @(posedge clk) begin
    if (rst_ni) begin
      for (int s = 0; s < MaxSlices; s++) begin
        if (ord.valid && ord.credit && ord.group[s]) entries_made[s]++;
        if (event_credit[s]) credits_back[s]++;
      end
    end
  end

  // Pair placement
  task automatic init_pair(warp_t leader, warp_t member, cta_t cta, logic [7:0] member_live = 8'hff,
                           bit merge_en = 1'b1, bit loadsplit_en = 1'b0);
    gang_hold[leader] = 1'b1;
    gang_hold[member] = 1'b1;
    for (int m = 0; m < 2; m++) begin
      warp_init.valid = 1'b1;
      warp_init.warp = (m == 0) ? leader : member;
      warp_init.cta = cta;
      warp_init.pc = BasePc;
      warp_init.live = (m == 0) ? 8'hff : member_live;
      warp_init.gang = GangTwo;
      warp_init.policy.merge_en = merge_en;
      warp_init.policy.loadsplit_en = loadsplit_en;
      tick();
    end
    gang_hold = '0;
  endtask

  task automatic join_pair(warp_t leader, warp_t member);
    gang_joined[leader] = 1'b1;
    gang_joined[member] = 1'b1;
    gang_width[leader] = GangTwo;
    gang_width[member] = GangTwo;
  endtask

  // A presented context changes only on an advance, a kill or a halt of its warp
  fetch_ctx_t ctx_before[NumWarps];

  task automatic tick();
    for (int w = 0; w < NumWarps; w++) ctx_before[w] = ctx_u[warp_of(w)];
    @(posedge clk);
    #1;
    cycle++;
    for (int w = 0; w < NumWarps; w++) begin
      if (!early_window && ctx_before[w].valid && !(adv.valid && adv.warp == warp_of(
              w
          )) && !kill.valid && !fault[0].valid && !(warp_init.valid && warp_init.warp == warp_of(
              w
          ))) begin
        check(ctx_u[warp_of(w)] == ctx_before[w], $sformatf(
              "warp %0d context changed without an advance (valid %0d to %0d, pc %h to %h, busy %0d)",
              w, ctx_before[w].valid, ctx_u[warp_of(w)].valid, ctx_before[w].pc,
              ctx_u[warp_of(w)].pc, event_busy[warp_of(w)]));
      end
    end
    drive_idle();
    monitor_exits();
    if (!ecc_expected) begin
      for (int s = 0; s < MaxSlices; s++) check(!err[s].valid, "table error reported");
      check(kill_req == '0, "table error killed a CTA");
    end
  endtask

  // Run the current program on a set of warps until every thread has ended
  task automatic run_phase(string name, int warps[$], int ctas[$], bit merge_en, int fault_warp,
                           int fault_at, int kill_cta, int kill_at);
    int start_cycle = cycle;
    bit busy;
    for (int t = 0; t < NumThreads; t++) begin
      decisions[t].delete();
      trace[t].delete();
      loop_count[t] = 0;
      halted[t] = 1'b0;
    end
    for (int w = 0; w < NumWarps; w++) begin
      mused[w]      = 1'b0;
      dead[w]       = 1'b0;
      mlive[w]      = '0;
      rotate_due[w] = 1'b0;
    end
    for (int cta = 0; cta < MaxCtas; cta++) begin
      bar_count[cta]   = 0;
      release_due[cta] = -1;
    end
    ord_queue.delete();
    exits_expected.delete();
    exits_optional.delete();

    // one warp_init per cycle
    for (int k = 0; k < warps.size(); k++) begin
      logic [7:0] live = (rand_below(4) == 0) ? 8'(8'hff >> rand_below(7)) : 8'hff;
      if (name == "eight splits, exit at leaves" || name == "eight splits, merge" ||
          name == "eight splits, merge disabled") begin
        live = 8'hff;
      end
      warp_init.valid = 1'b1;
      warp_init.warp  = warp_of(warps[k]);
      warp_init.cta   = cta_t'(ctas[k]);
      warp_init.pc    = BasePc;
      warp_init.live  = live;
      warp_init.gang  = GangOne;
      warp_init.policy.merge_en = merge_en;
      m_init(warps[k], ctas[k], live, merge_en);
      tick();
    end

    busy = 1'b1;
    while (busy && cycle - start_cycle < 20000) begin
      if (cycle - start_cycle == fault_at && fault_warp >= 0 && !dead[fault_warp] &&
          mlive[fault_warp] != '0) begin
        // drop its queued resolutions, and send nothing else for it this cycle
        for (int k = ord_queue.size() - 1; k >= 0; k--) begin
          if (ord_queue[k].w == fault_warp) ord_queue.delete(k);
        end
        send_fault(fault_warp);
      end
      if (cycle - start_cycle == kill_at && kill_cta >= 0) begin
        send_kill(kill_cta);
      end
      send_release();
      send_ord();
      fetch_one();
      tick();
      busy = 1'b0;
      for (int w = 0; w < NumWarps; w++) begin
        if (mused[w] && !dead[w] && mlive[w] != '0) busy = 1'b1;
      end
    end
    check(!busy, {name, ": threads still live after 20000 cycles"});
    repeat (8) tick();

    check(exits_expected.size() == 0, $sformatf(
          "%s: %0d exit reports missing", name, exits_expected.size()));
    foreach (exits_expected[k]) begin
      $display("  missing: warp %0d mask %b halt %0d (fault warp %0d at %0d, kill %0d at %0d)",
               exits_expected[k].w, exits_expected[k].mask, exits_expected[k].halt, fault_warp,
               fault_at, kill_cta, kill_at);
    end
    for (int k = 0; k < warps.size(); k++) begin
      check(!warp_live[warp_of(warps[k])] && !ctx_u[warp_of(warps[k])].valid, $sformatf(
            "%s: warp %0d still live", name, warps[k]));
      check_traces(warps[k]);
      if (name == "eight splits, merge") begin
        check(final_count[warps[k]] == 1, "eight splits did not reconverge before the exit");
      end
      if (name == "eight splits, merge disabled") begin
        check(final_count[warps[k]] == 8, "eight splits merged with merging disabled");
      end
    end
  endtask

  // Let every table event finish before the next look at the contexts
  task automatic wait_idle();
    int quiet = 0;
    for (int k = 0; k < 30 && quiet < 3; k++) begin
      quiet = (event_busy == '0) ? quiet + 1 : 0;
      if (quiet < 3) tick();
    end
    check(quiet == 3, "table events still busy after 30 cycles");
  endtask

  // A joined pair (slot 1 of slices 0 and 1) runs straight code with a
  // uniform branch: only the leader shows, with both members' lanes
  task automatic gang_phase();
    warp_t            leader = warp_of(1);
    warp_t            member = warp_of(5);
    logic       [7:0] live_member = 8'h3f;
    pc_t              expect_pc           [$];
    int               kinds               [$];
    fetch_ctx_t       c;

    clear_program();
    void'(emit(KindAlu, 0, 0, 0, 0));
    void'(emit(KindBra, int'(CondAlways), 3, 3, DecideAlways));
    void'(emit(KindAlu, 0, 0, 0, 0));
    void'(emit(KindAlu, 0, 0, 0, 0));
    final_exit = emit(KindExit, 0, 0, 0, 0);
    expect_pc = '{pc_of(0), pc_of(1), pc_of(3), pc_of(4)};

    gang_hold[leader] = 1'b1;
    gang_hold[member] = 1'b1;
    warp_init.valid = 1'b1;
    warp_init.warp = leader;
    warp_init.cta = 4'd6;
    warp_init.pc = BasePc;
    warp_init.live = 8'hff;
    warp_init.gang = GangTwo;
    warp_init.policy.merge_en = 1'b1;
    tick();
    warp_init.valid = 1'b1;
    warp_init.warp = member;
    warp_init.cta = 4'd6;
    warp_init.pc = BasePc;
    warp_init.live = live_member;
    warp_init.gang = GangTwo;
    warp_init.policy.merge_en = 1'b1;
    tick();
    check(!ctx_u[leader].valid && !ctx_u[member].valid, "forming gang is presented");
    gang_hold = '0;
    gang_joined[leader] = 1'b1;
    gang_joined[member] = 1'b1;
    gang_width[leader] = GangTwo;
    gang_width[member] = GangTwo;

    foreach (expect_pc[k]) begin
      int kind = prog_kind[index_of(expect_pc[k])];
      tick();
      wait_idle();
      c = ctx_u[leader];
      check(
          c.valid && c.pc == expect_pc[k] && c.width == GangTwo &&
            c.mask == gmask_t'({live_member, 8'hff}) && !ctx_u[member].valid,
          $sformatf(
          "joined pair context at step %0d: valid %0d pc %h mask %h width %0d",
          k,
          c.valid,
          c.pc,
          c.mask,
          c.width
          ));
      adv.valid   = 1'b1;
      adv.warp    = leader;
      adv.split   = c.split;
      adv.next_pc = c.pc + 8;
      adv.ctrl    = (kind != KindAlu);
      if (kind != KindAlu) begin
        tick();
        check(!ctx_u[leader].valid, "joined pair presented while its branch or exit waits");
        ord_valid = 1'b1;
        ord_slot  = slot_t'(1);
        ord_grp   = 4'b0011;
        for (int m = 0; m < 2; m++) begin
          lane_u[m].valid   = 1'b1;
          lane_u[m].slot    = slot_t'(1);
          lane_u[m].split   = c.split;
          lane_u[m].cta     = 4'd6;
          lane_u[m].pc      = c.pc;
          lane_u[m].mask    = (m == 0) ? 8'hff : live_member;
          lane_u[m].dec.op  = (kind == KindBra) ? OpBra : OpExit;
          lane_u[m].dec.rb  = '0;
          lane_u[m].dec.imm = {16'd2, 16'd2};
        end
        if (kind == KindExit) begin
          exits_expected.push_back('{w: 1, mask: 8'hff, halt: 1'b0});
          exits_expected.push_back('{w: 5, mask: live_member, halt: 1'b0});
        end
        tick();
        tick();
      end
    end
    repeat (4) tick();
    check(exits_expected.size() == 0, "joined pair exit reports missing");
    check(!warp_live[leader] && !warp_live[member], "joined pair still live after its exit");
    gang_joined = '0;
    gang_width  = '0;
  endtask

  // Gang branch split and re-join of a pair in slot 2
  localparam int SplitSlot = 2;

  function automatic bit ctx_is(warp_t w, pc_t pc, gmask_t mask, gang_e width);
    return ctx_u[w].valid && ctx_u[w].pc == pc && ctx_u[w].mask == mask && ctx_u[w].width == width;
  endfunction

  task automatic split_adv(warp_t w, split_t split, pc_t next_pc, bit ctrl);
    adv.valid   = 1'b1;
    adv.warp    = w;
    adv.split   = split;
    adv.next_pc = next_pc;
    adv.ctrl    = ctrl;
  endtask

  // One branch group: lanes of member m take the branch where taken[m] is set
  task automatic split_bra(smask_t group, split_t split, pc_t pc, int target, int reconv,
                           logic [1:0][7:0] masks, logic [1:0][7:0] taken);
    ord_valid = 1'b1;
    ord_slot  = slot_t'(SplitSlot);
    ord_grp   = group;
    for (int m = 0; m < 2; m++) begin
      if (!group[m]) continue;
      lane_u[m].valid   = 1'b1;
      lane_u[m].slot    = slot_t'(SplitSlot);
      lane_u[m].split   = split;
      lane_u[m].cta     = 4'd7;
      lane_u[m].pc      = pc;
      lane_u[m].mask    = masks[m];
      lane_u[m].dec.op  = OpBra;
      lane_u[m].dec.rb  = reg_t'(int'(CondNonzero) << 4);
      lane_u[m].dec.imm = {16'(target), 16'(reconv)};
      for (int l = 0; l < 8; l++) lane_u[m].a[l] = taken[m][l] ? 32'd5 : 32'd0;
    end
  endtask

  task automatic gang_split_phase(bit merge_en);
    warp_t            leader = warp_id(slice_t'(0), slot_t'(SplitSlot));
    warp_t            member = warp_id(slice_t'(1), slot_t'(SplitSlot));
    logic       [7:0] member_live = 8'h7e;
    pc_t              join_pc = BasePc + 32'h20;
    fetch_ctx_t       c;
    string            tag = merge_en ? "gang split" : "gang split, merge disabled";

    init_pair(leader, member, 4'd7, member_live, merge_en);
    join_pair(leader, member);
    tick();

    // Joined at the branch, leader takes it and the member falls through
    c = ctx_u[leader];
    wait_idle();
    check(ctx_is(leader, BasePc, {member_live, 8'hff}, GangTwo) && !ctx_u[member].valid, {
          tag, ": pair not presented joined at entry"});
    split_adv(leader, c.split, BasePc + 8, 1'b1);
    tick();
    split_bra(4'b0011, c.split, BasePc, 3, 4, {member_live, 8'hff}, {8'h00, 8'hff});
    tick();
    tick();
    wait_idle();
    check(ctx_is(leader, BasePc + 24, gmask_t'(8'hff), GangOne) && ctx_is(
          member, BasePc + 8, gmask_t'(member_live), GangOne), {
          tag, ": members not presented alone after a non-uniform branch"});

    // Leader reaches the re-join PC first and parks there
    split_adv(leader, ctx_u[leader].split, join_pc, 1'b0);
    tick();
    tick();
    wait_idle();
    check(!ctx_u[leader].valid == merge_en, {tag, ": leader parking at the re-join PC"});
    split_adv(member, ctx_u[member].split, BasePc + 16, 1'b0);
    tick();
    tick();
    wait_idle();
    check(ctx_is(member, BasePc + 16, gmask_t'(member_live), GangOne), {
          tag, ": member stopped before the re-join PC"});
    // The member parks with its last instruction still in decode
    ibuf_empty[member] = !merge_en;
    split_adv(member, ctx_u[member].split, join_pc, 1'b0);
    tick();
    repeat (3) tick();

    if (!merge_en) begin
      wait_idle();
      check(ctx_is(leader, join_pc, gmask_t'(8'hff), GangOne) && ctx_is(
            member, join_pc, gmask_t'(member_live), GangOne), {tag, ": members re-joined"});
      kill.valid = 1'b1;
      kill.cta   = 4'd7;
      tick();
      tick();
      check(!warp_live[leader] && !warp_live[member], {tag, ": killed pair still live"});
      gang_joined = '0;
      gang_width  = '0;
      return;
    end
    wait_idle();
    repeat (8) tick();
    check(!ctx_u[leader].valid && !ctx_u[member].valid, {
          tag, ": pair re-joined while the member's own instruction waits in decode"});
    ibuf_empty[member] = 1'b1;
    tick();
    wait_idle();
    check(ctx_is(leader, join_pc, {member_live, 8'hff}, GangTwo) && !ctx_u[member].valid, {
          tag, ": pair not re-joined at the re-join PC"});

    // A uniform ganged branch whose resolution overtakes decode's advance
    c = ctx_u[leader];
    early_window = 1'b1;
    split_bra(4'b0011, c.split, join_pc, 2, 2, {member_live, 8'hff}, {member_live, 8'hff});
    tick();
    tick();
    wait_idle();
    check(!ctx_u[leader].valid, {tag, ": stale context shown while an advance is owed"});
    split_adv(leader, c.split, join_pc + 8, 1'b1);
    tick();
    early_window = 1'b0;
    tick();
    wait_idle();
    check(ctx_is(leader, join_pc + 16, {member_live, 8'hff}, GangTwo) && !ctx_u[member].valid, {
          tag, ": pair not at the branch target after an early resolution"});

    // Exit together
    c = ctx_u[leader];
    split_adv(leader, c.split, join_pc + 24, 1'b1);
    tick();
    ord_valid = 1'b1;
    ord_slot  = slot_t'(SplitSlot);
    ord_grp   = 4'b0011;
    for (int m = 0; m < 2; m++) begin
      lane_u[m].valid  = 1'b1;
      lane_u[m].slot   = slot_t'(SplitSlot);
      lane_u[m].split  = c.split;
      lane_u[m].cta    = 4'd7;
      lane_u[m].pc     = join_pc + 16;
      lane_u[m].mask   = (m == 0) ? 8'hff : member_live;
      lane_u[m].dec.op = OpExit;
    end
    mcta[SplitSlot] = 7;
    mcta[NumSlots+SplitSlot] = 7;
    exits_expected.push_back('{w: SplitSlot, mask: 8'hff, halt: 1'b0});
    exits_expected.push_back('{w: NumSlots + SplitSlot, mask: member_live, halt: 1'b0});
    repeat (4) tick();
    wait_idle();
    check(exits_expected.size() == 0, {tag, ": exit reports missing"});
    check(!warp_live[leader] && !warp_live[member], {tag, ": pair still live after its exit"});
    gang_joined = '0;
    gang_width  = '0;
  endtask

  // A pair whose member has left (here it never had live lanes) still sends
  // the member's slice in its ganged groups, with no lanes there. The branch
  // splits the leader alone.
  task automatic gang_left_phase();
    warp_t leader = warp_id(slice_t'(0), slot_t'(SplitSlot));
    warp_t member = warp_id(slice_t'(1), slot_t'(SplitSlot));
    fetch_ctx_t c;

    init_pair(leader, member, 4'd7, 8'h00);
    gang_joined[leader] = 1'b1;
    gang_width[leader] = GangTwo;
    tick();
    wait_idle();
    check(ctx_is(leader, BasePc, gmask_t'(8'hff), GangTwo), "gang left: leader not presented");

    c = ctx_u[leader];
    split_adv(leader, c.split, BasePc + 8, 1'b1);
    tick();
    split_bra(4'b0011, c.split, BasePc, 3, 4, {8'h00, 8'hff}, {8'h00, 8'h0f});
    tick();
    tick();
    wait_idle();
    check(ctx_is(leader, BasePc + 24, gmask_t'(8'h0f), GangOne) ||
          ctx_is(leader, BasePc + 8, gmask_t'(8'hf0), GangOne),
          "gang left: leader not running alone after its branch split");

    kill.valid = 1'b1;
    kill.cta   = 4'd7;
    tick();
    tick();
    wait_idle();
    gang_joined = '0;
    gang_width  = '0;
  endtask

  // A joined pair in slot 3 presents a ganged branch in its CTA's kill cycle.
  // The gang manager clears the entry at that kill, so the branch reaches
  // res_q on dead warps that are no longer in a gang, and it must end there.
  localparam int KillSlot = 3;
  localparam int KillCta = 13;

  task automatic gang_kill_phase();
    warp_t leader = warp_id(slice_t'(0), slot_t'(KillSlot));
    warp_t member = warp_id(slice_t'(1), slot_t'(KillSlot));
    fetch_ctx_t c;

    init_pair(leader, member, cta_t'(KillCta));
    join_pair(leader, member);
    tick();
    wait_idle();
    check(ctx_is(leader, BasePc, gmask_t'(16'hffff), GangTwo), "gang kill: pair not presented");

    // Branch and kill in one cycle
    c = ctx_u[leader];
    split_adv(leader, c.split, BasePc + 8, 1'b1);
    tick();
    ord_valid = 1'b1;
    ord_slot  = slot_t'(KillSlot);
    ord_grp   = 4'b0011;
    for (int m = 0; m < 2; m++) begin
      lane_u[m].valid   = 1'b1;
      lane_u[m].slot    = slot_t'(KillSlot);
      lane_u[m].split   = c.split;
      lane_u[m].cta     = cta_t'(KillCta);
      lane_u[m].pc      = BasePc;
      lane_u[m].mask    = 8'hff;
      lane_u[m].dec.op  = OpBra;
      lane_u[m].dec.rb  = reg_t'(int'(CondNonzero) << 4);
      lane_u[m].dec.imm = {16'd3, 16'd4};
      for (int l = 0; l < 8; l++) lane_u[m].a[l] = l[0] ? 32'd5 : 32'd0;
    end
    kill.valid = 1'b1;
    kill.cta   = cta_t'(KillCta);
    tick();

    // Entry cleared by the kill
    gang_joined = '0;
    gang_width  = '0;
    tick();
    wait_idle();
    check(!ctx_u[leader].valid && !ctx_u[member].valid, "gang kill: killed pair still presented");
    check(!warp_live[leader] && !warp_live[member], "gang kill: killed pair still live");

    // The slot takes a lone warp of a new CTA
    warp_init.valid = 1'b1;
    warp_init.warp = leader;
    warp_init.cta = cta_t'(KillCta + 1);
    warp_init.pc = BasePc;
    warp_init.live = 8'hff;
    warp_init.gang = GangOne;
    warp_init.policy.merge_en = 1'b1;
    tick();
    tick();
    wait_idle();
    check(ctx_is(leader, BasePc, gmask_t'(8'hff), GangOne),
          "gang kill: new warp of the slot not presented");
    kill.valid = 1'b1;
    kill.cta   = cta_t'(KillCta + 1);
    tick();
    tick();
    wait_idle();
  endtask

  // Flip stored bits of a warp's row through the RAM model's hook. Word 0 of
  // the row holds split 0, whose mask sits at row bits 12 to 5.
  localparam int EccWarp = 2;
  localparam int EccCta = 9;

  task automatic ecc_start();
    warp_init.valid = 1'b1;
    warp_init.warp = warp_of(EccWarp);
    warp_init.cta = cta_t'(EccCta);
    warp_init.pc = BasePc;
    warp_init.live = 8'hff;
    warp_init.gang = GangOne;
    warp_init.policy.merge_en = 1'b1;
    tick();
    repeat (6) tick();
    check(ctx_u[warp_of(EccWarp)].valid, "warp for the ECC test not presented");
  endtask

  // Advance over a control instruction and resolve it on the ordered path
  task automatic ecc_resolve(op_e op, output bit seen_err, output err_evt_t seen,
                             output logic [MaxCtas-1:0] seen_kill, output pc_t at_pc);
    fetch_ctx_t c = ctx_u[warp_of(EccWarp)];
    at_pc     = c.pc;
    seen_err  = 1'b0;
    seen      = '0;
    seen_kill = '0;
    adv.valid   = 1'b1;
    adv.warp    = warp_of(EccWarp);
    adv.split   = c.split;
    adv.next_pc = c.pc + 8;
    adv.ctrl    = 1'b1;
    tick();
    ord_valid = 1'b1;
    ord_slot  = slot_t'(EccWarp);
    ord_grp   = 4'b0001;
    lane_u[0].valid   = 1'b1;
    lane_u[0].slot    = slot_t'(EccWarp);
    lane_u[0].split   = c.split;
    lane_u[0].cta     = cta_t'(EccCta);
    lane_u[0].pc      = c.pc;
    lane_u[0].mask    = 8'hff;
    lane_u[0].dec.op  = op;
    lane_u[0].dec.rb  = reg_t'(int'(CondAlways) << 4);
    lane_u[0].dec.imm = {16'd2, 16'd3};
    for (int k = 0; k < 10; k++) begin
      tick();
      if (err[0].valid) begin
        seen_err = 1'b1;
        seen     = err[0];
      end
      seen_kill |= kill_req;
    end
  endtask

  task automatic ecc_phase();
    bit              seen_err;
    err_evt_t        seen;
    logic [MaxCtas-1:0] seen_kill;
    pc_t             at_pc;

    // One flipped bit is corrected, logged without the interrupt, and written back
    ecc_expected = 1'b1;
    ecc_start();
    dut.g_slice[0].g_table.u_table.u_ram.gsc_ram_flip(EccWarp, 6);
    exits_expected.delete();
    mcta[EccWarp] = EccCta;
    ecc_resolve(OpBra, seen_err, seen, seen_kill, at_pc);
    check(seen_err && seen.rec.cls == ErrTableCorrected && !seen.irq &&
          seen.rec.warp == warp_of(EccWarp) && seen.rec.cta == cta_t'(EccCta) &&
          seen.rec.addr == addr_t'(EccWarp), $sformatf(
          "corrected table error: seen %0d class %0d irq %0d warp %h cta %0d", seen_err,
          seen.rec.cls, seen.irq, seen.rec.warp, seen.rec.cta));
    check(seen.rec.pc == at_pc, $sformatf(
          "corrected table error: pc %08h, expected the branch at %08h", seen.rec.pc, at_pc));
    check(seen_kill == '0, "corrected table error killed a CTA");
    check(ctx_u[warp_of(EccWarp)].valid && ctx_u[warp_of(EccWarp)].pc == BasePc + 16 &&
          ctx_u[warp_of(EccWarp)].mask == gmask_t'(8'hff),
          "warp not at the branch target with every lane after a corrected error");

    // The scrubbed row reads clean on the next event
    exits_expected.push_back('{w: EccWarp, mask: 8'hff, halt: 1'b0});
    ecc_resolve(OpExit, seen_err, seen, seen_kill, at_pc);
    check(exits_expected.size() == 0, "exit report missing after the scrub");
    check(!seen_err && seen_kill == '0, "table error reported again after the scrub");
    check(!warp_live[warp_of(EccWarp)], "warp still live after its exit");
    exits_expected.delete();

    // Two flipped bits in one word kill the CTA and load no context
    ecc_start();
    dut.g_slice[0].g_table.u_table.u_ram.gsc_ram_flip(EccWarp, 6);
    dut.g_slice[0].g_table.u_table.u_ram.gsc_ram_flip(EccWarp, 9);
    ecc_resolve(OpBra, seen_err, seen, seen_kill, at_pc);
    check(seen_err && seen.rec.cls == ErrTableParity && seen.irq &&
          seen.rec.warp == warp_of(EccWarp) && seen.rec.cta == cta_t'(EccCta), $sformatf(
          "uncorrectable table error: seen %0d class %0d irq %0d", seen_err, seen.rec.cls, seen.irq));
    check(seen.rec.pc == at_pc, $sformatf(
          "uncorrectable table error: pc %08h, expected the branch at %08h", seen.rec.pc, at_pc));
    check(seen_kill == 16'(1 << EccCta), "uncorrectable table error killed the wrong CTA");
    check(!ctx_u[warp_of(EccWarp)].valid, "context loaded from an uncorrectable row");
    kill.valid = 1'b1;
    kill.cta   = cta_t'(EccCta);
    tick();
    tick();
    check(!warp_live[warp_of(EccWarp)] && !event_busy[warp_of(EccWarp)], "killed warp still live");
    ecc_expected = 1'b0;
    tick();
  endtask

  // A ganged branch finds a table error in both member slices in one cycle,
  // a corrected one in the leader's row and an uncorrectable one in the
  // member's, and each slice's error gets its own record
  task automatic ecc_gang_phase();
    warp_t leader = warp_of(EccWarp);
    warp_t member = warp_of(EccWarp + NumSlots);
    fetch_ctx_t c;
    bit [1:0] seen = '0;
    err_evt_t [1:0] got;
    logic [MaxCtas-1:0] seen_kill = '0;

    ecc_expected = 1'b1;
    exits_expected.delete();
    // The member is placed first here
    gang_hold[leader] = 1'b1;
    gang_hold[member] = 1'b1;
    foreach (got[m]) begin
      warp_init.valid = 1'b1;
      warp_init.warp = (m == 0) ? leader : member;
      warp_init.cta = cta_t'(EccCta);
      warp_init.pc = BasePc;
      warp_init.live = 8'hff;
      warp_init.gang = GangTwo;
      warp_init.policy.merge_en = 1'b1;
      tick();
    end
    gang_hold = '0;
    join_pair(leader, member);
    repeat (6) tick();
    c = ctx_u[leader];
    check(c.valid && c.width == GangTwo, "gang for the two-slice ECC test not presented");

    dut.g_slice[0].g_table.u_table.u_ram.gsc_ram_flip(EccWarp, 6);
    dut.g_slice[1].g_table.u_table.u_ram.gsc_ram_flip(EccWarp, 6);
    dut.g_slice[1].g_table.u_table.u_ram.gsc_ram_flip(EccWarp, 9);
    adv.valid   = 1'b1;
    adv.warp    = leader;
    adv.split   = c.split;
    adv.next_pc = c.pc + 8;
    adv.ctrl    = 1'b1;
    tick();
    ord_valid = 1'b1;
    ord_slot  = slot_t'(EccWarp);
    ord_grp   = 4'b0011;
    for (int m = 0; m < 2; m++) begin
      lane_u[m].valid   = 1'b1;
      lane_u[m].slot    = slot_t'(EccWarp);
      lane_u[m].split   = c.split;
      lane_u[m].cta     = cta_t'(EccCta);
      lane_u[m].pc      = c.pc;
      lane_u[m].mask    = 8'hff;
      lane_u[m].dec.op  = OpBra;
      lane_u[m].dec.rb  = reg_t'(int'(CondAlways) << 4);
      lane_u[m].dec.imm = {16'd2, 16'd3};
    end
    for (int k = 0; k < 10; k++) begin
      tick();
      for (int m = 0; m < 2; m++) begin
        check(!(seen[m] && err[m].valid), $sformatf("second table record of slice %0d", m));
        if (err[m].valid) begin
          seen[m] = 1'b1;
          got[m]  = err[m];
        end
      end
      for (int s = 2; s < MaxSlices; s++) check(!err[s].valid, "table record outside the gang");
      seen_kill |= kill_req;
    end
    check(seen == 2'b11, $sformatf("two-slice table errors gave records of slices %b", seen));
    check(got[0].rec.cls == ErrTableCorrected && !got[0].irq && got[0].rec.warp == leader &&
          got[0].rec.cta == cta_t'(EccCta) && got[0].rec.addr == addr_t'(EccWarp), $sformatf(
          "leader's record: class %0d irq %0d warp %h", got[0].rec.cls, got[0].irq,
          got[0].rec.warp));
    check(got[1].rec.cls == ErrTableParity && got[1].irq && got[1].rec.warp == member &&
          got[1].rec.cta == cta_t'(EccCta) && got[1].rec.addr == addr_t'(EccWarp), $sformatf(
          "member's record: class %0d irq %0d warp %h", got[1].rec.cls, got[1].irq,
          got[1].rec.warp));
    check(seen_kill == 16'(1 << EccCta), "two-slice table error killed the wrong CTA");

    kill.valid = 1'b1;
    kill.cta   = cta_t'(EccCta);
    tick();
    tick();
    check(!warp_live[leader] && !warp_live[member], "killed gang still live");
    gang_joined = '0;
    gang_width  = '0;
    ecc_expected = 1'b0;
    tick();
  endtask

  // A kill or a halt lands while the warp's branch event is in the table
  // pipeline: the event must load no context and write nothing
  task automatic drop_phase(bit use_halt);
    bit              seen_err;
    err_evt_t        seen;
    logic [MaxCtas-1:0] seen_kill;
    pc_t             at_pc;
    string           tag = use_halt ? "halt with an event in flight" : "kill with an event in flight";
    ecc_expected = 1'b0;
    ecc_start();
    exits_expected.delete();
    exits_optional.delete();
    mcta[EccWarp] = EccCta;
    if (use_halt) exits_expected.push_back('{w: EccWarp, mask: 8'hff, halt: 1'b1});
    fork
      ecc_resolve(OpBra, seen_err, seen, seen_kill, at_pc);
      begin
        repeat (2) @(posedge clk);
        #2;
        if (use_halt) begin
          fault[0].valid = 1'b1;
          fault[0].slot  = slot_t'(EccWarp);
          fault[0].group = 4'b0001;
          fault[0].cta   = cta_t'(EccCta);
        end else begin
          kill.valid = 1'b1;
          kill.cta   = cta_t'(EccCta);
        end
      end
    join
    check(!ctx_u[warp_of(EccWarp)].valid && !event_busy[warp_of(EccWarp)], {
          tag, ": context loaded or event still busy"});
    check(!warp_live[warp_of(EccWarp)], {tag, ": warp still live"});
    check(exits_expected.size() == 0, {tag, ": halt report missing"});
    exits_expected.delete();
  endtask

  // ---------------------------------------------------------------------------
  // Events of one warp back to back, on a table slice driven directly. The
  // unit never sends them (a warp's context is invalid until its event ends),
  // so this checks the bypass of the rows just written.
  // ---------------------------------------------------------------------------

  localparam int BypassSlot = 1;

  resolve_t                  bt_res;
  slot_vec_t                 bt_init;
  slot_vec_t                 bt_park;
  split_t    [MaxSlots-1:0]  bt_split;
  pc_t       [MaxSlots-1:0]  bt_pc;
  lmask_t    [MaxSlots-1:0]  bt_mask;
  slot_vec_t                 bt_linked;
  slot_vec_t                 bt_stop_valid;
  pc_t       [MaxSlots-1:0]  bt_stop_pc;
  lmask_t    [MaxSlots-1:0]  bt_live;
  ctx_load_t                 bt_load;
  slot_vec_t                 bt_busy;
  table_err_t                bt_err;
  int                        bt_bypasses = 0;
  ctx_load_t                 bt_loads      [$];

  logic bt_credit;
  logic [2:0] bt_entries;

  gsc_diverge_table #(
      .NumSlots(NumSlots)
  ) u_bypass_table (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .res_i           (bt_res),
      .res_entry_i     (bt_res.valid),
      .init_req_i      (bt_init),
      .park_req_i      (bt_park),
      .rejoin_req_i    ('0),
      .drop_i          ('0),
      .ctx_split_i     (bt_split),
      .ctx_pc_i        (bt_pc),
      .ctx_mask_i      (bt_mask),
      .ctx_linked_i    (bt_linked),
      .ctx_stop_valid_i(bt_stop_valid),
      .ctx_stop_pc_i   (bt_stop_pc),
      .live_i          (bt_live),
      .merge_en_i      ('1),
      .epoch_i         ('0),
      .dead_i          (~slot_vec_t'(1 << BypassSlot)),
      .load_o          (bt_load),
      .busy_o          (bt_busy),
      .entry_busy_o    (),
      .credit_o        (bt_credit),
      .entries_o       (bt_entries),
      .err_o           (bt_err)
  );

  always @(posedge clk) begin
    if (u_bypass_table.m_q.valid && u_bypass_table.m_from_w_q) bt_bypasses++;
    if (u_bypass_table.d_q.valid && (u_bypass_table.d_from_w || u_bypass_table.d_from_h1)) begin
      bt_bypasses++;
    end
    if (bt_load.valid) bt_loads.push_back(bt_load);
  end

  // Running context of the slot, as the warp would hold it
  task automatic bt_context(split_t split, pc_t pc, lmask_t mask, logic linked, pc_t stop_pc);
    bt_split[BypassSlot]      = split;
    bt_pc[BypassSlot]         = pc;
    bt_mask[BypassSlot]       = mask;
    bt_linked[BypassSlot]     = linked;
    bt_stop_valid[BypassSlot] = linked;
    bt_stop_pc[BypassSlot]    = stop_pc;
  endtask

  function automatic resolve_t bt_resolve(event_e kind, lmask_t taken, lmask_t lanes, pc_t target,
                                          pc_t fall, pc_t reconv);
    resolve_t r;
    r        = '0;
    r.valid  = 1'b1;
    r.kind   = kind;
    r.slot   = slot_t'(BypassSlot);
    r.taken  = taken;
    r.lanes  = lanes;
    r.target = target;
    r.fall   = fall;
    r.reconv = reconv;
    return r;
  endfunction

  // Loads arrive in event order, one per event
  task automatic bt_expect(string what, logic ready, pc_t pc, lmask_t mask, logic stop_valid,
                           pc_t stop_pc);
    ctx_load_t load;
    for (int k = 0; k < 8 && bt_loads.size() == 0; k++) begin
      @(posedge clk);
      #1;
      bt_res  = '0;
      bt_init = '0;
      bt_park = '0;
    end
    check(bt_loads.size() > 0, {"back to back, no load after ", what});
    if (bt_loads.size() == 0) return;
    load = bt_loads.pop_front();
    check(load.ready == ready && (!ready || (load.pc == pc && load.mask == mask &&
          load.stop_valid == stop_valid && (!stop_valid || load.stop_pc == stop_pc))), $sformatf(
          "back to back, %s: ready %0d pc %h mask %b stop %0d %h", what, load.ready, load.pc,
          load.mask, load.stop_valid, load.stop_pc));
  endtask

  task automatic bt_step();
    @(posedge clk);
    #1;
    bt_res  = '0;
    bt_init = '0;
    bt_park = '0;
  endtask

  localparam pc_t BtEntry = 32'h0000_2000;
  localparam pc_t BtTarget = 32'h0000_2040;
  localparam pc_t BtFall = 32'h0000_2008;
  localparam pc_t BtReconv = 32'h0000_2080;
  localparam pc_t BtLoop = 32'h0000_2100;

  task automatic bypass_phase();
    bt_res        = '0;
    bt_init       = '0;
    bt_park       = '0;
    bt_split      = '0;
    bt_pc         = '0;
    bt_mask       = '0;
    bt_linked     = '0;
    bt_stop_valid = '0;
    bt_stop_pc    = '0;
    bt_live       = '0;

    // Initialization
    bt_live[BypassSlot] = 8'hff;
    bt_context('0, BtEntry, 8'hff, 1'b0, '0);
    bt_init[BypassSlot] = 1'b1;
    repeat (8) bt_step();
    bt_expect("initialization", 1'b1, BtEntry, 8'hff, 1'b0, '0);

    // Cycle 0: a divergent branch. Split 0 keeps the taken side and the
    // fall side takes free split 1.
    bt_res = bt_resolve(EventBranch, 8'h0f, '0, BtTarget, BtFall, BtReconv);
    bt_step();

    // Cycle 1: the taken side exits (bypass from the write stage)
    bt_res = bt_resolve(EventExit, '0, 8'h0f, '0, '0, '0);
    bt_context(3'd0, BtTarget, 8'h0f, 1'b1, BtReconv);
    bt_step();

    // Cycle 3: the fall side parks at the merge PC (from the row written a cycle before)
    bt_context(3'd1, BtReconv, 8'hf0, 1'b1, BtReconv);
    bt_park[BypassSlot] = 1'b1;
    bt_step();
    bt_step();
    bt_live[BypassSlot] = 8'hf0;
    bt_step();

    // Cycle 6: a uniform branch (from the row written two cycles before)
    bt_res = bt_resolve(EventBranch, 8'hff, '0, BtLoop, BtReconv + 8, BtLoop);
    bt_context(3'd1, BtReconv, 8'hf0, 1'b0, '0);
    bt_step();
    repeat (8) bt_step();

    // Far apart, the row read from the RAM agrees
    bt_res = bt_resolve(EventExit, '0, 8'hf0, '0, '0, '0);
    bt_context(3'd1, BtLoop, 8'hf0, 1'b0, '0);
    bt_step();
    bt_step();
    bt_live[BypassSlot] = 8'h00;
    repeat (6) bt_step();

    bt_expect("the divergent branch", 1'b1, BtFall, 8'hf0, 1'b1, BtReconv);
    bt_expect("the exit", 1'b1, BtFall, 8'hf0, 1'b1, BtReconv);
    bt_expect("the park", 1'b1, BtReconv, 8'hf0, 1'b0, '0);
    bt_expect("the uniform branch", 1'b1, BtLoop, 8'hf0, 1'b0, '0);
    bt_expect("the last exit", 1'b0, '0, '0, 1'b0, '0);
    check(bt_loads.size() == 0, "back to back, more loads than events");
    check(bt_bypasses == 3, $sformatf("back to back events took the bypass %0d times", bt_bypasses));
    check(!bt_err.valid, "back to back events read a bad row");
  endtask


  // ---------------------------------------------------------------------------
  // Event input under load: a 32-slot table with a resolution or barrier
  // event offered in every cycle within the credits, initializations
  // requested in every cycle, void entries and kills
  // ---------------------------------------------------------------------------

  localparam int StressSlots = MaxSlots;
  localparam int StressCycles = 3000;
  localparam int StressCredits = 4;
  localparam int StressRoundTrip = 3;
  localparam int PickBound = 12;
  localparam int InitBound = StressSlots * PickBound;

  resolve_t   st_res;
  logic       st_entry;
  slot_vec_t  st_init;
  slot_vec_t  st_drop;
  ctx_load_t  st_load;
  slot_vec_t  st_busy;
  logic       st_credit;
  logic [2:0] st_entries;
  table_err_t st_err;
  pc_t        [MaxSlots-1:0] st_pc;

  gsc_diverge_table #(
      .NumSlots(StressSlots)
  ) u_stress_table (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .res_i           (st_res),
      .res_entry_i     (st_entry),
      .init_req_i      (st_init),
      .park_req_i      ('0),
      .rejoin_req_i    ('0),
      .drop_i          (st_drop),
      .ctx_split_i     ('0),
      .ctx_pc_i        (st_pc),
      .ctx_mask_i      ('1),
      .ctx_linked_i    ('0),
      .ctx_stop_valid_i('0),
      .ctx_stop_pc_i   ('0),
      .live_i          ('1),
      .merge_en_i      ('1),
      .epoch_i         ('0),
      .dead_i          ('0),
      .load_o          (st_load),
      .load_valid_o    (),
      .busy_o          (st_busy),
      .entry_busy_o    (),
      .credit_o        (st_credit),
      .entries_o       (st_entries),
      .err_o           (st_err)
  );

  typedef struct {
    int id;
    int slot;
    bit live;     // a resolution, not a void entry
    bit dropped;  // its slot was dropped while it waited
    int due;
  } st_event_t;

  st_event_t st_flight[$];   // granted, not yet at the table
  st_event_t st_sent[$];     // at the table, not yet served
  int st_credits;
  int st_returned;
  int st_entries_sent;
  int st_served;
  int st_voids;
  int st_drops;
  int st_init_at[StressSlots];
  int st_inits_served;
  int st_init_wait_max;
  int st_pick_wait;
  int st_pick_wait_max;
  int st_pick_slot;
  int st_next_id;
  bit st_outstanding[StressSlots];
  bit st_needs_init[StressSlots];

  function automatic resolve_t st_event(int id, int slot, bit bar);
    resolve_t r;
    r        = '0;
    r.valid  = 1'b1;
    r.kind   = bar ? EventBar : EventBranch;
    r.slot   = slot_t'(slot);
    r.taken  = 8'hff;
    r.target = pc_t'(32'h0010_0000 + 8 * id);
    r.fall   = pc_t'(32'h0020_0000 + 8 * id);
    r.reconv = pc_t'(32'h0030_0000);
    return r;
  endfunction

  // One cycle of the stress stimulus and its checks
  task automatic stress_cycle(bit offer);
    int slot;
    bit bar;
    st_res   = '0;
    st_entry = 1'b0;
    st_init  = '0;
    st_drop  = '0;

    // A grant in this cycle reaches the table StressRoundTrip cycles later
    if (offer && st_credits > 0) begin
      slot = rand_below(StressSlots);
      if (!st_outstanding[slot] && !st_needs_init[slot]) begin
        st_event_t e;
        e.id = st_next_id++;
        e.slot = slot;
        e.live = rand_below(8) != 0;
        e.dropped = 1'b0;
        e.due = cycle + StressRoundTrip;
        st_flight.push_back(e);
        st_outstanding[slot] = e.live;
        st_credits--;
      end
    end
    if (st_flight.size() > 0 && st_flight[0].due <= cycle) begin
      st_event_t e;
      e = st_flight.pop_front();
      bar = e.live && rand_below(6) == 0;
      st_entry = 1'b1;
      st_res = st_event(e.id, e.slot, bar);
      st_res.valid = e.live;
      if (bar) st_needs_init[e.slot] = 1'b1;
      if (!e.live) st_voids++;
      st_sent.push_back(e);
      st_entries_sent++;
    end

    // Initializations offered in every cycle, and now and then a kill
    if (offer) begin
      slot = rand_below(StressSlots);
      st_init[slot] = 1'b1;
      if (st_init_at[slot] < 0) st_init_at[slot] = cycle;
      if (rand_below(40) == 0) begin
        slot = rand_below(StressSlots);
        st_drop[slot] = 1'b1;
        st_drops++;
        foreach (st_sent[k]) if (st_sent[k].slot == slot) st_sent[k].dropped = 1'b1;
        // the pending init of the slot goes with it, unless requested now
        if (!st_init[slot]) st_init_at[slot] = -1;
      end
    end

    #1;
    // Resolution served at the select stage: the oldest entry still live
    if (u_stress_table.u_select.sel_valid && !u_stress_table.u_select.take_req) begin
      int id;
      bit found = 1'b0;
      id = int'((u_stress_table.u_select.pick_res.target - 32'h0010_0000) / 8);
      while (st_sent.size() > 0 && !found) begin
        st_event_t e;
        e = st_sent.pop_front();
        if (e.id == id) begin
          found = 1'b1;
          check(e.live && !e.dropped, $sformatf("event input: entry %0d served though void or dropped", id));
          st_outstanding[e.slot] = 1'b0;
          st_served++;
        end else begin
          check(!e.live || e.dropped, $sformatf("event input: resolution %0d lost (served %0d)", e.id, id));
          if (e.live) st_outstanding[e.slot] = 1'b0;
        end
      end
      check(found, $sformatf("event input: resolution %0d served twice or never sent", id));
    end

    // Requests: each pick is served within PickBound cycles
    if (u_stress_table.u_select.req_valid && !u_stress_table.u_select.take_req) begin
      if (int'(u_stress_table.u_select.req_slot) == st_pick_slot) st_pick_wait++;
      else st_pick_wait = 1;
      st_pick_slot = int'(u_stress_table.u_select.req_slot);
      if (st_pick_wait > st_pick_wait_max) st_pick_wait_max = st_pick_wait;
    end else begin
      st_pick_wait = 0;
      st_pick_slot = -1;
    end
    if (u_stress_table.u_select.take_req && u_stress_table.u_select.req_kind == EventInit &&
        !st_drop[u_stress_table.u_select.req_slot]) begin
      slot = int'(u_stress_table.u_select.req_slot);
      if (st_init_at[slot] >= 0) begin
        if (cycle - st_init_at[slot] > st_init_wait_max) st_init_wait_max = cycle - st_init_at[slot];
        st_init_at[slot] = st_init[slot] ? cycle : -1;
      end
      st_needs_init[slot] = 1'b0;
      st_inits_served++;
    end
    if (st_credit) begin
      st_credits++;
      st_returned++;
    end
    check(st_entries <= 3'(StressCredits), "event input: queue past its depth");
    check(st_credits <= StressCredits, "event input: more credits back than taken");
    check(!st_err.valid, "event input: table error");
    @(posedge clk);
    cycle++;
  endtask

  task automatic stress_phase();
    st_res = '0;
    st_entry = 1'b0;
    st_init = '0;
    st_drop = '0;
    st_credits = StressCredits;
    st_returned = 0;
    st_entries_sent = 0;
    st_served = 0;
    st_voids = 0;
    st_drops = 0;
    st_inits_served = 0;
    st_init_wait_max = 0;
    st_pick_wait = 0;
    st_pick_wait_max = 0;
    st_pick_slot = -1;
    st_next_id = 1;
    st_flight.delete();
    st_sent.delete();
    for (int t = 0; t < MaxSlots; t++) st_pc[t] = pc_t'(32'h0040_0000 + 32'h100 * t);
    for (int t = 0; t < StressSlots; t++) begin
      st_init_at[t] = -1;
      st_outstanding[t] = 1'b0;
      st_needs_init[t] = 1'b1;
    end

    // Every slot starts from an initialization, all requested at once
    st_init = '1;
    for (int t = 0; t < StressSlots; t++) st_init_at[t] = cycle;
    @(negedge clk);
    for (int n = 0; n < StressCycles; n++) begin
      @(negedge clk);
      stress_cycle(1'b1);
      #1;
    end
    for (int n = 0; n < 400; n++) begin
      @(negedge clk);
      stress_cycle(1'b0);
      #1;
    end

    $display("event input: %0d entries (%0d void), %0d served, %0d kills, %0d inits, longest pick wait %0d, longest init wait %0d",
             st_entries_sent, st_voids, st_served, st_drops, st_inits_served, st_pick_wait_max,
             st_init_wait_max);
    check(st_returned == st_entries_sent, $sformatf("event input: %0d credits back for %0d entries",
                                                    st_returned, st_entries_sent));
    check(st_credits == StressCredits, "event input: credits missing at the end");
    foreach (st_sent[k]) begin
      check(!st_sent[k].live || st_sent[k].dropped, $sformatf("event input: resolution %0d never served",
                                                               st_sent[k].id));
    end
    check(st_entries_sent > StressCycles / 2, "event input: too few entries offered");
    check(st_voids > 10 && st_drops > 10, "event input: too few void entries or kills");
    check(st_inits_served > StressCycles / 16, $sformatf("event input: only %0d inits served", st_inits_served));
    check(st_pick_wait_max <= PickBound, $sformatf("event input: a pick waited %0d cycles", st_pick_wait_max));
    check(st_init_wait_max <= InitBound, $sformatf("event input: an init waited %0d cycles", st_init_wait_max));
  endtask

  // ---------------------------------------------------------------------------
  // Load split of a joined pair in slot 3
  // ---------------------------------------------------------------------------

  localparam int LsplitSlot = 3;
  localparam cta_t LsplitCta = 4'd11;

  function automatic bit ctx_alone(warp_t w, pc_t pc, lmask_t mask);
    return ctx_u[w].valid && ctx_u[w].pc == pc && ctx_u[w].mask == gmask_t'(mask) &&
        ctx_u[w].width == GangOne && ctx_u[w].lsplit;
  endfunction

  function automatic bit ctx_joined(warp_t w, pc_t pc, gmask_t mask);
    return ctx_is(w, pc, mask, GangTwo) && !ctx_u[w].lsplit;
  endfunction

  // The split-check load of the pair passes the ordered path
  task automatic lsplit_load(pc_t pc, logic [1:0][7:0] masks);
    ord_valid = 1'b1;
    ord_slot  = slot_t'(LsplitSlot);
    ord_grp   = 4'b0011;
    for (int m = 0; m < 2; m++) begin
      lane_u[m].valid      = 1'b1;
      lane_u[m].slot       = slot_t'(LsplitSlot);
      lane_u[m].cta        = LsplitCta;
      lane_u[m].pc         = pc;
      lane_u[m].mask       = masks[m];
      lane_u[m].dec.op     = OpLdg;
      lane_u[m].dec.pipe   = PipeMem;
      lane_u[m].dec.lsplit = 1'b1;
    end
  endtask

  task automatic lsplit_decide(bit split, cta_t cta = LsplitCta);
    lsplit.valid = 1'b1;
    lsplit.slot  = slot_t'(LsplitSlot);
    lsplit.group = 4'b0011;
    lsplit.cta   = cta;
    lsplit.split = split;
  endtask

  task automatic lsplit_park(warp_t w, pc_t pc);
    split_adv(w, ctx_u[w].split, pc, 1'b0);
    adv.park = 1'b1;
  endtask

  task automatic lsplit_start(bit merge_en, lmask_t member_live);
    warp_t leader = warp_id(slice_t'(0), slot_t'(LsplitSlot));
    warp_t member = warp_id(slice_t'(1), slot_t'(LsplitSlot));
    init_pair(leader, member, LsplitCta, member_live, merge_en, 1'b1);
    join_pair(leader, member);
    tick();
    wait_idle();
  endtask

  task automatic lsplit_end();
    kill.valid = 1'b1;
    kill.cta   = LsplitCta;
    tick();
    tick();
    wait_idle();
    gang_joined = '0;
    gang_width  = '0;
    ibuf_empty  = '1;
    warp_busy   = '0;
  endtask

  // Split after the advance, run alone, park in front of the shuffle and re-join
  task automatic lsplit_phase(bit merge_en);
    warp_t      leader = warp_id(slice_t'(0), slot_t'(LsplitSlot));
    warp_t      member = warp_id(slice_t'(1), slot_t'(LsplitSlot));
    lmask_t     member_live = 8'h3c;
    gmask_t     both = {member_live, 8'hff};
    pc_t        shfl_pc = BasePc + 32'h20;
    string      tag = merge_en ? "load split" : "load split, merge disabled";
    fetch_ctx_t c;

    lsplit_start(merge_en, member_live);
    check(ctx_joined(leader, BasePc, both) && !ctx_u[member].valid, {
          tag, ": pair not presented joined at entry"});

    // The load's control advance, then its group on the ordered path
    c = ctx_u[leader];
    split_adv(leader, c.split, BasePc + 8, 1'b1);
    tick();
    lsplit_load(BasePc, {member_live, 8'hff});
    tick();
    repeat (3) tick();
    check(!ctx_u[leader].valid && !ctx_u[member].valid, {
          tag, ": pair presented while its split-check load waits for the decision"});
    lsplit_decide(1'b1);
    tick();
    tick();
    check(ctx_alone(leader, BasePc + 8, 8'hff) && ctx_alone(member, BasePc + 8, member_live), {
          tag, ": members not presented alone at the load's next PC after a split"});
    check(event_busy == '0, {tag, ": the split raised a table event"});

    // The leader runs ahead and parks in front of the shuffle
    split_adv(leader, ctx_u[leader].split, BasePc + 24, 1'b0);
    tick();
    check(ctx_alone(leader, BasePc + 24, 8'hff), {tag, ": leader did not run on alone"});
    lsplit_park(leader, shfl_pc);
    tick();
    tick();
    check(!ctx_u[leader].valid && ctx_alone(member, BasePc + 8, member_live), {
          tag, ": leader not parked, or the member stopped with it"});

    // The member parks with work still in decode, and then still busy
    split_adv(member, ctx_u[member].split, BasePc + 16, 1'b0);
    tick();
    ibuf_empty[member] = 1'b0;
    lsplit_park(member, shfl_pc);
    tick();
    repeat (4) tick();
    check(!ctx_u[leader].valid && !ctx_u[member].valid, {
          tag, ": re-joined while the member's instruction waits in decode"});
    ibuf_empty[member] = 1'b1;
    warp_busy[member]  = 1'b1;
    repeat (4) tick();
    check(!ctx_u[leader].valid && !ctx_u[member].valid, {
          tag, ": re-joined while the member still has a pending write"});
    check(event_busy == '0, {tag, ": a park raised a table event"});
    warp_busy[member] = 1'b0;
    tick();
    tick();
    check(ctx_joined(leader, shfl_pc, both) && !ctx_u[member].valid, {
          tag, ": pair not re-joined in front of the shuffle"});
    check(event_busy == '0, {tag, ": the re-join raised a table event"});

    // A decision that no split-check load asked for is dropped
    lsplit_decide(1'b1);
    tick();
    tick();
    check(ctx_joined(leader, shfl_pc, both), {tag, ": a stray decision split the pair"});

    // Decision ahead of the advance, no split: the pair runs on joined
    c = ctx_u[leader];
    early_window = 1'b1;
    split_adv(leader, c.split, shfl_pc + 8, 1'b0);
    tick();
    split_adv(leader, c.split, shfl_pc + 16, 1'b1);
    lsplit_load(shfl_pc + 8, {member_live, 8'hff});
    tick();
    lsplit_decide(1'b0);
    tick();
    early_window = 1'b0;
    tick();
    tick();
    check(ctx_joined(leader, shfl_pc + 16, both) && !ctx_u[member].valid, {
          tag, ": pair not joined after a decision without a split"});

    // Decision ahead of the advance, with a split
    c = ctx_u[leader];
    lsplit_load(shfl_pc + 16, {member_live, 8'hff});
    tick();
    early_window = 1'b1;
    lsplit_decide(1'b1);
    tick();
    tick();
    tick();
    split_adv(leader, c.split, shfl_pc + 24, 1'b1);
    tick();
    early_window = 1'b0;
    tick();
    tick();
    check(ctx_alone(leader, shfl_pc + 24, 8'hff) && ctx_alone(member, shfl_pc + 24, member_live), {
          tag, ": members not alone after a decision that overtook the advance"});

    // Both members park at once with their first pair (a branch first)
    lsplit_park(member, shfl_pc + 24);
    tick();
    check(!ctx_u[member].valid && ctx_alone(leader, shfl_pc + 24, 8'hff), {
          tag, ": member did not park at its next PC"});
    lsplit_park(leader, shfl_pc + 24);
    tick();
    tick();
    tick();
    check(ctx_joined(leader, shfl_pc + 24, both) && !ctx_u[member].valid, {
          tag, ": pair not re-joined at the load's next PC"});
    lsplit_end();
  endtask

  // Kill or halt of a load-split pair, and a stale decision for the next CTA
  task automatic lsplit_fault_phase();
    warp_t      leader = warp_id(slice_t'(0), slot_t'(LsplitSlot));
    warp_t      member = warp_id(slice_t'(1), slot_t'(LsplitSlot));
    lmask_t     member_live = 8'hf0;
    gmask_t     both = {member_live, 8'hff};
    fetch_ctx_t c;

    // Kill while split
    lsplit_start(1'b1, member_live);
    c = ctx_u[leader];
    split_adv(leader, c.split, BasePc + 8, 1'b1);
    lsplit_load(BasePc, {member_live, 8'hff});
    tick();
    lsplit_decide(1'b1);
    tick();
    tick();
    check(ctx_alone(leader, BasePc + 8, 8'hff) && ctx_alone(member, BasePc + 8, member_live),
          "load split, kill: pair did not split");
    lsplit_park(leader, BasePc + 8);
    tick();
    kill.valid = 1'b1;
    kill.cta   = LsplitCta;
    tick();
    tick();
    check(!warp_live[leader] && !warp_live[member] && !ctx_u[leader].valid &&
          !ctx_u[member].valid, "load split, kill: killed pair still live or presented");
    gang_joined = '0;
    gang_width  = '0;
    wait_idle();

    // The next CTA in the same slots ignores a decision of the old one
    lsplit_start(1'b1, member_live);
    lsplit_decide(1'b1);
    tick();
    tick();
    check(ctx_joined(leader, BasePc, both) && !dut.g_slice[0].g_slot[LsplitSlot].g_warp.u_warp.lsplit_q &&
          !dut.g_slice[1].g_slot[LsplitSlot].g_warp.u_warp.lsplit_q,
          "load split, reuse: a decision of the killed CTA split the new pair");

    // Halt of the member while split: the leader parks and re-joins alone
    c = ctx_u[leader];
    split_adv(leader, c.split, BasePc + 8, 1'b1);
    lsplit_load(BasePc, {member_live, 8'hff});
    tick();
    lsplit_decide(1'b1);
    tick();
    tick();
    mcta[NumSlots+LsplitSlot] = int'(LsplitCta);
    exits_expected.push_back('{w: NumSlots + LsplitSlot, mask: member_live, halt: 1'b1});
    fault[0].valid = 1'b1;
    fault[0].slot  = slot_t'(LsplitSlot);
    fault[0].group = 4'b0010;
    fault[0].cta   = LsplitCta;
    tick();
    repeat (3) tick();
    gang_joined[member] = 1'b0;
    check(exits_expected.size() == 0, "load split, halt: halt report of the member missing");
    lsplit_park(leader, BasePc + 8);
    tick();
    repeat (3) tick();
    check(ctx_joined(leader, BasePc + 8, gmask_t'(8'hff)) && !ctx_u[member].valid,
          "load split, halt: leader did not re-join after its member halted");
    lsplit_end();

    // Kill and halt from three cycles before to three cycles after the decision
    for (int offset = -3; offset <= 3; offset++) begin
      for (int use_halt = 0; use_halt < 2; use_halt++) begin
        lsplit_start(1'b1, member_live);
        c = ctx_u[leader];
        split_adv(leader, c.split, BasePc + 8, 1'b1);
        lsplit_load(BasePc, {member_live, 8'hff});
        tick();
        exits_expected.delete();
        exits_optional.delete();
        for (int k = -4; k <= 4; k++) begin
          if (k == 0) lsplit_decide(1'b1);
          if (k == offset && use_halt == 0) begin
            kill.valid = 1'b1;
            kill.cta   = LsplitCta;
          end
          if (k == offset && use_halt == 1) begin
            mcta[LsplitSlot] = int'(LsplitCta);
            exits_optional.push_back('{w: LsplitSlot, mask: 8'hff, halt: 1'b1});
            fault[0].valid = 1'b1;
            fault[0].slot  = slot_t'(LsplitSlot);
            fault[0].group = 4'b0001;
            fault[0].cta   = LsplitCta;
          end
          tick();
        end
        repeat (3) tick();
        if (use_halt == 0) begin
          check(!warp_live[leader] && !warp_live[member] && !ctx_u[leader].valid &&
                !ctx_u[member].valid, $sformatf(
                "load split, kill at offset %0d: pair still live or presented", offset));
        end else begin
          gang_joined[leader] = 1'b0;
          tick();
          check(!ctx_u[leader].valid && !warp_live[leader], $sformatf(
                "load split, halt at offset %0d: leader still live", offset));
          // The member runs alone after a split, or joined (alone in its gang) without one
          check(ctx_u[member].valid && ctx_u[member].pc == BasePc + 8, $sformatf(
                "load split, halt at offset %0d: member stopped", offset));
        end
        lsplit_end();
        exits_optional.delete();
      end
    end
  endtask

  initial begin
    int warps[$];
    int ctas [$];

    drive_idle();
    repeat (3) @(posedge clk);
    rst_ni = 1'b1;
    tick();

    // eight splits of one warp, every leaf exits on its own
    clear_program();
    gen_eight(1'b1);
    run_phase("eight splits, exit at leaves", '{0}, '{1}, 1'b1, -1, 0, -1, 0);

    // eight splits that reconverge in nested merges before one exit
    clear_program();
    gen_eight(1'b0);
    run_phase("eight splits, merge", '{0, 5}, '{1, 2}, 1'b1, -1, 0, -1, 0);
    run_phase("eight splits, merge disabled", '{3}, '{1}, 1'b0, -1, 0, -1, 0);

    // barrier with a divergent if/else ahead of it, one CTA of eight warps
    clear_program();
    gen_barrier();
    run_phase("barrier", '{0, 1, 2, 3, 4, 5, 6, 7}, '{4, 4, 4, 4, 4, 4, 4, 4}, 1'b1, -1, 0, -1, 0);
    run_phase("barrier, merge disabled", '{0, 1, 2, 3, 4, 5, 6, 7}, '{4, 4, 4, 4, 4, 4, 4, 4}, 1'b0,
              -1, 0, -1, 0);

    clear_program();
    gen_barrier_exit();
    run_phase("barrier ahead of a merge point", '{0, 1, 4, 6}, '{5, 5, 5, 5}, 1'b1, -1, 0, -1, 0);
    clear_program();
    gen_barrier();

    // fault halts one warp while its CTA runs on, also across a barrier
    run_phase("fault at barrier", '{0, 4, 6}, '{7, 7, 7}, 1'b1, 4, 15, -1, 0);
    clear_program();
    gen_random(1'b1, 1'b1);
    run_phase("fault", '{1, 2, 5}, '{3, 3, 3}, 1'b1, 2, 12, -1, 0);

    // kill one CTA, the other finishes
    clear_program();
    gen_random(1'b1, 1'b1);
    run_phase("kill", '{0, 1, 4, 5}, '{8, 9, 8, 9}, 1'b1, -1, 0, 8, 20);

    for (int w = 0; w < NumWarps; w++) mused[w] = 1'b0;
    mcta[1] = 6;
    mcta[5] = 6;
    exits_expected.delete();
    gang_phase();
    gang_split_phase(1'b1);
    gang_split_phase(1'b0);
    gang_left_phase();
    gang_kill_phase();
    ecc_phase();
    ecc_gang_phase();
    drop_phase(1'b0);
    drop_phase(1'b1);
    bypass_phase();
    stress_phase();
    lsplit_phase(1'b1);
    lsplit_phase(1'b0);
    lsplit_fault_phase();

    // random programs, random warps and policy
    for (int iter = 0; iter < 300; iter++) begin
      int n;
      int fault_warp;
      int kill_cta;
      n = 1 + rand_below(NumWarps);
      fault_warp = -1;
      kill_cta = -1;
      warps.delete();
      ctas.delete();
      for (int w = 0; w < NumWarps && warps.size() < n; w++) begin
        if (rand_below(2) == 0 || NumWarps - w <= n - warps.size()) begin
          warps.push_back(w);
          ctas.push_back(10 + rand_below(3));
        end
      end
      if (rand_below(4) == 0) fault_warp = warps[rand_below(warps.size())];
      if (fault_warp < 0 && rand_below(6) == 0) kill_cta = 10 + rand_below(3);
      clear_program();
      gen_random(1'b1, 1'b1);
      run_phase($sformatf("random %0d", iter), warps, ctas, rand_below(4) != 0, fault_warp,
                5 + rand_below(60), kill_cta, 5 + rand_below(80));
    end

    for (int s = 0; s < MaxSlices; s++) begin
      check(entries_made[s] == credits_back[s], $sformatf(
            "slice %0d returned %0d credits for %0d entries", s, credits_back[s], entries_made[s]));
    end
    $display("entries made per slice %0d %0d %0d %0d", entries_made[0], entries_made[1],
             entries_made[2], entries_made[3]);
    check(waits_after_exit > 0, "no exit left a split waiting at the barrier as the context");
    $display("exits that left a waiting split as the context: %0d", waits_after_exit);
    check(early_releases > 0, "no barrier release landed while an arrival event was in flight");
    $display("barrier releases with an arrival event in flight: %0d", early_releases);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
