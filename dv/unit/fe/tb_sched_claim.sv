// Scheduler test of the lone claim when a starving warp loses its readiness,
// and of the take when a staged instruction is killed
module tb_sched_claim;

  import gsc_pkg::*;

  localparam gsc_cfg_t Cfg = GscFullCfg;
  localparam int Slice = 1;
  localparam int Blocker = 3;
  localparam int StarveCycles = 64;
  localparam int OrdLimit = 4;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  `include "sched_dut.svh"

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;
  int cycle = 0;

  function automatic void check(string what, bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // Inputs change after the falling edge, and the claim is read just before
  // the rising edge
  task automatic step();
    @(negedge clk);
    cycle++;
    #4;
  endtask

  // The claim equals the present one while no readiness falls
  task automatic step_same(string what);
    step();
    check($sformatf("%s: claim as the present starving ready warps", what),
          starve == (dut.starving_ready != '0));
  endtask

  // A warp becomes ready a cycle after its head appears and waits until it
  // starves. The held issue stage keeps the scheduler from picking it.
  task automatic starve_warp(string what, int slot, bit store);
    int waited = 0;
    head[slot] = instruction(store, slot);
    step_same(what);
    ready[slot] = 1'b1;
    while (!dut.starving[slot] && waited < StarveCycles + 4) begin
      step_same(what);
      waited++;
    end
    check($sformatf("%s: warp %0d starved after %0d cycles", what, slot, waited),
          dut.starving[slot] && waited >= StarveCycles - 1);
    check($sformatf("%s: claim in the first cycle of the flag", what), starve);
    repeat (3) step_same(what);
  endtask

  // The warp's readiness falls without an issue. The claim stays for exactly
  // that cycle and ends with the flag.
  task automatic drop_warp(string what, int slot, bit kill);
    @(negedge clk);
    cycle++;
    ready[slot] = 1'b0;
    kill_slots[slot] = kill;
    #4;
    check($sformatf("%s: no starving ready warp after the drop", what), dut.starving_ready == '0);
    check($sformatf("%s: claim for one more cycle", what), starve);
    @(negedge clk);
    cycle++;
    kill_slots = '0;
    #4;
    check($sformatf("%s: flag cleared a cycle after the drop", what), !dut.starving[slot]);
    check($sformatf("%s: claim ended a cycle after the drop", what), !starve);
    repeat (4) step_same(what);
  endtask

  // ---------------------------------------------------------------------------
  // Kill of a staged instruction
  // ---------------------------------------------------------------------------

  // Warp Staged waits in the issue stage with go low, and warp Next is ready
  // behind it. Staged's CTA is killed in cycle K. With go set in K the slice
  // takes Next in K, so Next is staged and issues in K + 1. With go low in K
  // nothing issues, the stage is empty in K + 1 and takes Next then, so Next
  // is staged in K + 2.
  localparam int Staged = 4;
  localparam int Next = 5;

  task automatic kill_staged(string what, bit go_in_kill);
    go = 1'b0;
    head[Staged] = instruction(1'b0, Staged);
    head[Next] = instruction(1'b0, Next);
    step();

    // Staged enters the empty stage and waits there
    @(negedge clk);
    cycle++;
    ready[Staged] = 1'b1;
    #4;
    check({what, ": staged warp picked"}, pick_valid && int'(pick_slot) == Staged);
    @(negedge clk);
    cycle++;
    ready[Staged] = 1'b0;
    ready[Next] = 1'b1;
    #4;
    check({what, ": staged warp waits with go low"},
          stage.valid && int'(stage.slot) == Staged && !issue.valid);
    step();
    check({what, ": nothing loads over a waiting stage"},
          stage.valid && int'(stage.slot) == Staged && !issue.valid);

    // Kill cycle
    @(negedge clk);
    cycle++;
    kill_slots[Staged] = 1'b1;
    go = go_in_kill;
    #4;
    check({what, ": no issue in the kill cycle"}, !issue.valid);
    if (go_in_kill) begin
      check({what, ": next warp picked in the kill cycle"}, pick_valid && int'(pick_slot) == Next);
    end

    @(negedge clk);
    cycle++;
    kill_slots = '0;
    if (go_in_kill) ready[Next] = 1'b0;
    #4;
    if (go_in_kill) begin
      check({what, ": next warp taken in the kill cycle"},
            stage.valid && int'(stage.slot) == Next);
      check({what, ": next warp issues in the cycle after the kill"},
            issue.valid && int'(issue.slot) == Next);
    end else begin
      check({what, ": stage empty in the cycle after the kill"}, !stage.valid && !issue.valid);
      check({what, ": next warp picked in the cycle after the kill"},
            pick_valid && int'(pick_slot) == Next);
      @(negedge clk);
      cycle++;
      ready[Next] = 1'b0;
      #4;
      check({what, ": next warp taken a cycle after the kill"},
            stage.valid && int'(stage.slot) == Next && !issue.valid);
      @(negedge clk);
      cycle++;
      go = 1'b1;
      #4;
      check({what, ": next warp issues once go is set"}, issue.valid && int'(issue.slot) == Next);
    end

    // Let the stage drain
    go = 1'b1;
    head = '0;
    repeat (2) step();
    check({what, ": stage empty at the end"}, !stage.valid);
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    sched_inputs_at_rest();
    go = 1'b0;

    repeat (4) @(negedge clk);
    rst_ni = 1'b1;

    // One instruction enters the issue stage and stays, because go is low
    head[Blocker] = instruction(1'b0, Blocker);
    step();
    @(negedge clk);
    cycle++;
    ready[Blocker] = 1'b1;
    #4;
    check("blocker picked", pick_valid && int'(pick_slot) == Blocker);
    @(negedge clk);
    cycle++;
    ready[Blocker] = 1'b0;
    #4;
    check("stage held", stage.valid && int'(stage.slot) == Blocker);

    // A kill, a halt and a head dropped by a fault each take a starving warp's
    // readiness away without an issue
    starve_warp("kill", 9, 1'b0);
    drop_warp("kill", 9, 1'b1);
    starve_warp("halt", 10, 1'b0);
    drop_warp("halt", 10, 1'b0);
    starve_warp("fault drop", 11, 1'b1);
    drop_warp("fault drop", 11, 1'b0);

    // A starving store held by a full share makes no claim, before and after
    // the share fills
    starve_warp("full share", 12, 1'b1);
    ord_held = 4'(OrdLimit);
    repeat (3) step_same("full share");
    check("full share: held store makes no claim", !starve && dut.starving[12]);
    ord_held = '0;
    repeat (3) step_same("share open again");
    check("share open again: held store claims again", starve);
    check("blocker still staged: nothing loads while go is low", stage.valid &&
          int'(stage.slot) == Blocker);

    // The kill cases start from reset
    rst_ni = 1'b0;
    sched_inputs_at_rest();
    repeat (2) @(negedge clk);
    rst_ni = 1'b1;
    kill_staged("kill with go low", 1'b0);
    kill_staged("kill with go set", 1'b1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scheduler claim test failed");
    $finish(0);
  end

endmodule
