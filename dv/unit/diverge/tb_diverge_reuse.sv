// Unit testbench of warp slot reuse through decode's advance queue, the gang
// manager and the divergence unit
`timescale 1ns / 1ps

module tb_diverge_reuse;
  import gsc_pkg::*;

  localparam gsc_cfg_t TbCfg = '{
      num_slices: 4,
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

  localparam int NumSlices = 4;
  localparam int NumSlots = 4;
  localparam pc_t OldPc = 32'h0000_1000;
  localparam pc_t NewPc = 32'h0000_4000;
  localparam cta_t OldCta = 4'd2;
  localparam cta_t NewCta = 4'd5;
  localparam int MaxGap = 8;
  localparam int LoadLimit = 200;

  // Old occupants of the slot
  localparam int OldLone = 0;
  localparam int OldGang = 1;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk = ~clk;

  // Decode's advance queue
  logic                            write_valid;
  warp_t                           write_warp;
  pc_t                             write_next_pc;
  warp_vec_t                       clear;
  split_t     [ MaxWarps-1:0]      split = '0;
  fetch_adv_t                      adv;

  // Divergence unit and gang manager
  warp_init_t                      warp_init;
  kill_t                           kill = '0;
  ord_group_t                      ord;
  kill_t                           bar_release = '0;
  fault_t     [          1:0]      fault = '0;
  fetch_ctx_t [ MaxWarps-1:0]      ctx;
  exit_evt_t  [MaxSlices-1:0]      exit_evt;
  warp_vec_t                       warp_live;
  warp_vec_t                       warp_blocked;
  err_evt_t   [MaxSlices-1:0]      err;
  logic       [  MaxCtas-1:0]      kill_req;
  br_res_t    [MaxSlices-1:0]      br_res;
  warp_vec_t                       event_busy;
  logic       [MaxSlices-1:0]      event_credit;
  logic       [MaxSlices-1:0][2:0] event_entries;
  warp_vec_t                       gang_joined;
  warp_vec_t                       gang_hold;
  gang_e      [ MaxWarps-1:0]      gang_width;
  ord_req_t   [MaxSlices-1:0]      ord_req = '0;
  ord_gnt_t                        ord_gnt;
  err_evt_t                        gang_err;
  logic       [  MaxCtas-1:0]      gang_kill_req;

  // Decode drops the queued advance of a placed warp
  always_comb begin
    clear = '0;
    if (warp_init.valid) clear[warp_init.warp] = 1'b1;
  end

  gsc_decode_adv u_adv (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .write_valid_i  ({1'b0, write_valid}),
      .write_warp_i   ({warp_t'(0), write_warp}),
      .write_next_pc_i({pc_t'(0), write_next_pc}),
      .write_ctrl_i   (2'b01),
      .write_park_i   (2'b00),
      .clear_i        (clear),
      .split_i        (split),
      .adv_o          (adv),
      /* verilator lint_off PINCONNECTEMPTY */
      .pending_o      (),
      .pending_next_o ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The testbench drives the ordered path itself, so the gang manager's
  // arbiter grants nothing and takes no credits back
  gsc_gang #(
      .Cfg(TbCfg)
  ) u_gang (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .warp_init_i   (warp_init),
      .kill_i        (kill),
      .cta_dead_i    ('0),
      .ord_req_i     (ord_req),
      .lsu_ready_i   (1'b1),
      .event_credit_i('0),
      .ord_gnt_o     (ord_gnt),
      .ord_i         (ord),
      .err_o         (gang_err),
      .kill_req_o    (gang_kill_req),
      .warp_live_i   (warp_live),
      .br_res_i      (br_res),
      .gang_joined_o (gang_joined),
      .gang_hold_o   (gang_hold),
      .gang_width_o  (gang_width)
  );

  gsc_diverge #(
      .Cfg(TbCfg)
  ) dut (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .warp_init_i    (warp_init),
      .kill_i         (kill),
      .adv_i          (adv),
      .ord_i          (ord),
      .bar_release_i  (bar_release),
      .fault_i        (fault),
      .ctx_o          (ctx),
      .exit_o         (exit_evt),
      .warp_live_o    (warp_live),
      .warp_blocked_o (warp_blocked),
      .err_o          (err),
      .kill_req_o     (kill_req),
      .event_busy_o   (event_busy),
      .event_credit_o (event_credit),
      .event_entries_o(event_entries),
      .gang_joined_i  (gang_joined),
      .gang_hold_i    (gang_hold),
      .gang_width_i   (gang_width),
      .br_res_o       (br_res),
      .ibuf_empty_i   ('1),
      .warp_busy_i    ('0),
      .lsplit_i       ('0)
  );

  // Advances that reach each context
  logic [NumSlices-1:0][NumSlots-1:0] adv_hit;

  for (genvar s = 0; s < NumSlices; s++) begin : g_hit_slice
    for (genvar t = 0; t < NumSlots; t++) begin : g_hit_slot
      assign adv_hit[s][t] = dut.g_slice[s].g_slot[t].g_warp.u_warp.adv_i;
    end
  end

  // Results
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  string case_name;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s: %s", $time, case_name, what);
    end
  endfunction

  // Monitor
  //
  // A new warp has fetched nothing in these cases, so every advance that
  // reaches it after its initialization cycle is stale. The old leader's
  // advance arriving after a new warp of the slot exists is the hazard the
  // cases must reach.
  bit    fresh              [NumSlices][NumSlots];
  int    stale_advances = 0;
  bit    new_placed;
  bit    old_arrived;
  bit    old_after_new;
  warp_t old_leader;

  always @(posedge clk) begin
    if (rst_ni) begin
      for (int s = 0; s < NumSlices; s++) begin
        for (int t = 0; t < NumSlots; t++) begin
          if (adv_hit[s][t] && fresh[s][t] && !(warp_init.valid && warp_init.warp == warp_id(
                  slice_t'(s), slot_t'(t)
              ))) begin
            stale_advances++;
            check(1'b0, $sformatf(
                  "advance of warp %0d reached new warp (%0d, %0d) at cycle %0d",
                  adv.warp,
                  s,
                  t,
                  cycle
                  ));
          end
        end
      end
      if (adv.valid && adv.warp == old_leader) begin
        old_arrived = 1'b1;
        if (new_placed) old_after_new = 1'b1;
      end
      if (warp_init.valid && warp_init.cta == NewCta) begin
        fresh[warp_init.warp[6:5]][warp_init.warp[4:0]] = 1'b1;
        new_placed = 1'b1;
      end
    end
  end

  task automatic drive_idle();
    warp_init     = '0;
    ord           = '0;
    write_valid   = 1'b0;
    write_warp    = '0;
    write_next_pc = '0;
  endtask

  task automatic tick();
    @(posedge clk);
    #1;
    cycle++;
    drive_idle();
  endtask

  task automatic restart();
    rst_ni = 1'b0;
    drive_idle();
    repeat (2) @(posedge clk);
    #1;
    rst_ni = 1'b1;
    for (int s = 0; s < NumSlices; s++) begin
      for (int t = 0; t < NumSlots; t++) fresh[s][t] = 1'b0;
    end
    new_placed    = 1'b0;
    old_arrived   = 1'b0;
    old_after_new = 1'b0;
    tick();
  endtask

  function automatic smask_t gang_slices(gang_e width);
    unique case (width)
      GangFour: return 4'b1111;
      GangTwo:  return 4'b0011;
      default:  return 4'b0001;
    endcase
  endfunction

  function automatic int gang_size(gang_e width);
    return $countones(gang_slices(width));
  endfunction

  task automatic init_warp(warp_t w, cta_t cta, pc_t pc, gang_e width, smask_t members);
    warp_init.valid = 1'b1;
    warp_init.warp = w;
    warp_init.cta = cta;
    warp_init.pc = pc;
    warp_init.live = 8'hff;
    warp_init.gang = width;
    warp_init.members = members;
    warp_init.policy.merge_en = 1'b1;
  endtask

  // Wait until the warp or gang presented at the leader is ready
  task automatic wait_ready(warp_t leader, gang_e width, output bit ok);
    ok = 1'b0;
    for (int c = 0; c < LoadLimit; c++) begin
      if (ctx[leader].valid && ctx[leader].width == width) begin
        ok = 1'b1;
        return;
      end
      tick();
    end
  endtask

  // The old warp or gang at slot t, leader in slice 0, exits through the
  // ordered path before decode's advance of its last pair leaves
  task automatic old_exit(int t, gang_e width);
    smask_t members = gang_slices(width);
    bit ok;
    bit quiet;

    for (int m = 0; m < NumSlices; m++) begin
      if (members[m]) begin
        init_warp(warp_id(slice_t'(m), slot_t'(t)), OldCta, OldPc, width, members);
        tick();
      end
    end
    wait_ready(old_leader, width, ok);
    check(ok, "old warp never became ready");

    ord.valid  = 1'b1;
    ord.credit = 1'b1;
    ord.slot   = slot_t'(t);
    ord.group  = members;
    for (int m = 0; m < NumSlices; m++) begin
      if (members[m]) begin
        ord.lane[m].valid    = 1'b1;
        ord.lane[m].slot     = slot_t'(t);
        ord.lane[m].split    = ctx[old_leader].split;
        ord.lane[m].cta      = OldCta;
        ord.lane[m].pc       = OldPc;
        ord.lane[m].mask     = 8'hff;
        ord.lane[m].dec.op   = OpExit;
        ord.lane[m].dec.pipe = PipeCtrl;
      end
    end
    tick();

    quiet = 1'b0;
    for (int c = 0; c < LoadLimit && !quiet; c++) begin
      quiet = 1'b1;
      for (int m = 0; m < NumSlices; m++) begin
        automatic warp_t w = warp_id(slice_t'(m), slot_t'(t));
        if (members[m] && (warp_live[w] || event_busy[w] || gang_joined[w])) quiet = 1'b0;
      end
      if (!quiet) tick();
    end
    check(quiet, "old warps did not drain after their exit");
  endtask

  int case_slot = 0;

  function automatic int first_slice(smask_t members);
    for (int m = 0; m < NumSlices; m++) begin
      if (members[m]) return m;
    end
    return 0;
  endfunction

  // A new gang (or lone warp) is placed on slot t with gap idle cycles between
  // its members' initializations, leader first or last. The old leader's last
  // pair is written into decode's queue in cycle write_at of the placement
  // window. With nothing else queued it leaves two cycles later, so the write
  // cycle stands for how long the round robin held it.
  task automatic run_case(int old_kind, gang_e old_width, gang_e new_width, smask_t new_members,
                          int gap, bit leader_last, int write_at);
    warp_t order[$];
    int init_at[$];
    int last_init;
    int end_at;
    warp_t presented;
    bit ok;

    restart();
    old_leader = warp_id(slice_t'(0), slot_t'(case_slot));
    old_exit(case_slot, (old_kind == OldLone) ? GangOne : old_width);

    for (int m = 0; m < NumSlices; m++) begin
      if (new_members[m]) order.push_back(warp_id(slice_t'(m), slot_t'(case_slot)));
    end
    if (leader_last) order.reverse();
    presented = warp_id(slice_t'(first_slice(new_members)), slot_t'(case_slot));
    for (int k = 0; k < order.size(); k++) init_at.push_back(3 + k * (gap + 1));
    last_init = init_at[init_at.size()-1];
    end_at = ((write_at > last_init) ? write_at : last_init) + 12;

    for (int c = 0; c <= end_at; c++) begin
      for (int k = 0; k < order.size(); k++) begin
        if (c == init_at[k]) init_warp(order[k], NewCta, NewPc, new_width, new_members);
      end
      if (c == write_at) begin
        write_valid   = 1'b1;
        write_warp    = old_leader;
        write_next_pc = OldPc + 8;
      end
      tick();
    end

    wait_ready(presented, new_width, ok);
    check(ok, "new warp never became ready");
    check(ctx[presented].pc == NewPc, $sformatf(
          "new warp presented at %h instead of the entry PC %h", ctx[presented].pc, NewPc));
    for (int m = 0; m < NumSlices; m++) begin
      check(
          ctx[presented].mask[8*m+:8] == (new_members[m] && new_width != GangOne ? 8'hff :
                                            (m == 0 && new_width == GangOne ? 8'hff : 8'h00)),
          $sformatf("new context mask %h", ctx[presented].mask));
    end
  endtask

  // Tallies per group of cases
  int group_cases;
  int group_hazards;
  int group_dropped;

  task automatic group_start();
    group_cases   = 0;
    group_hazards = 0;
    group_dropped = 0;
  endtask

  task automatic group_count();
    group_cases++;
    if (old_after_new) group_hazards++;
    if (!old_arrived) group_dropped++;
  endtask

  task automatic group_end(string name, bit need_hazard);
    $display("%-44s %4d cases, old advance after a new init in %0d, dropped in %0d", name,
             group_cases, group_hazards, group_dropped);
    case_name = name;
    if (need_hazard) check(group_hazards > 0, "no case delivered the old advance after a new init");
  endtask

  // New gangs on a slot whose old slice-0 warp owes its advance
  task automatic gang_cases(int old_kind, gang_e old_width, gang_e new_width, bit leader_last);
    smask_t members = gang_slices(new_width);
    int span;
    string name;
    string old_name;

    if (old_kind == OldLone) old_name = "old lone warp";
    else old_name = $sformatf("old gang of %0d", gang_size(old_width));
    name = $sformatf(
        "%s, new gang of %0d, leader %s",
        old_name,
        gang_size(
            new_width
        ),
        leader_last ? "last" : "first"
    );
    group_start();
    for (int gap = 0; gap <= MaxGap; gap++) begin
      span = (gang_size(new_width) - 1) * (gap + 1);
      // The old pair is written before the leader is placed, at the latest
      // in the cycle before
      for (int write_at = 0; write_at < 3 + (leader_last ? span : 0); write_at++) begin
        case_name = $sformatf("%s, gap %0d, write %0d", name, gap, write_at);
        case_slot = (case_slot + 1) % NumSlots;
        run_case(old_kind, old_width, new_width, members, gap, leader_last, write_at);
        group_count();
      end
    end
    group_end(name, leader_last);
  endtask

  // A lone warp in an old member slice while the old leader's advance waits
  task automatic member_slice_cases(gang_e old_width);
    string name;

    name = $sformatf("old gang of %0d, new lone warp in slice 1", gang_size(old_width));
    group_start();
    for (int write_at = 0; write_at <= 3 + 8; write_at++) begin
      case_name = $sformatf("%s, write %0d", name, write_at);
      case_slot = (case_slot + 1) % NumSlots;
      run_case(OldGang, old_width, GangOne, 4'b0010, 0, 1'b0, write_at);
      group_count();
    end
    group_end(name, 1'b1);
  endtask

  initial begin
    drive_idle();
    for (int old_kind = OldLone; old_kind <= OldGang; old_kind++) begin
      for (int old_size = 2; old_size <= 4; old_size += 2) begin
        automatic gang_e old_width = (old_size == 4) ? GangFour : GangTwo;
        if (old_kind == OldLone && old_size == 4) continue;
        for (int new_size = 2; new_size <= 4; new_size += 2) begin
          automatic gang_e new_width = (new_size == 4) ? GangFour : GangTwo;
          gang_cases(old_kind, old_width, new_width, 1'b0);
          gang_cases(old_kind, old_width, new_width, 1'b1);
        end
      end
    end
    member_slice_cases(GangTwo);
    member_slice_cases(GangFour);

    case_name = "all cases";
    check(stale_advances == 0, $sformatf("%0d stale advances", stale_advances));
    $display("%0d stale advances", stale_advances);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
