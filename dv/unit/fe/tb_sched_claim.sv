// Scheduler test of the lone claim when a starving warp loses its readiness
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

  function automatic issue_t instruction(bit store, int slot);
    issue_t entry;
    entry = '0;
    entry.slot = slot_t'(slot);
    entry.mask = '1;
    entry.group = smask_t'(1 << Slice);
    entry.dec.op = store ? OpStg : OpAdd;
    entry.dec.pipe = store ? PipeMem : PipeInt;
    return entry;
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

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scheduler claim test failed");
    $finish(0);
  end

endmodule
