// Scheduler test of the turns that lone warps and gangs take at the LSU-path share
module tb_sched_turns;

  import gsc_pkg::*;

  localparam gsc_cfg_t Cfg = GscFullCfg;
  localparam int Slice = 1;
  localparam int LoneWarps = 8;
  localparam int Gangs = 6;
  localparam int GangBase = 16;
  localparam int AluRun = 12;
  localparam int GangGap = 2;
  localparam int ServeCycles = 12;
  localparam int RunCycles = 20000;
  localparam int OrdLimit = 4;

  // The rule counts from the 64th waiting cycle. The starvation flag, the
  // claim and the share gate are flops, so the testbench allows three more.
  localparam int StarveCycles = 64;
  localparam int Margin = 3;

  // After it has starved, a lone store needs at most one share place for
  // each lone store ahead of it in the round robin, one for the gang store
  // that may come between two of them, and the four places the share holds
  // already. A place opens every ServeCycles, plus the gate's latency.
  localparam int LoneBound = StarveCycles + (2 * LoneWarps + OrdLimit) * (ServeCycles + Margin);

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  `include "sched_dut.svh"

  // Decode holds gangs from the share limit of the cycle before
  logic ord_full;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) ord_full <= 1'b0;
    else ord_full <= ord_full_next;
  end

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

  // ---------------------------------------------------------------------------
  // Warps and the decoder's gang hold
  // ---------------------------------------------------------------------------

  // Lone warps run AluRun ALU instructions and then a store, over and over.
  // Every gang has a store at its head whenever it is ready.
  int alu_left[LoneWarps];
  int lone_gap[LoneWarps];
  int store_wait[LoneWarps];
  int lone_stores[LoneWarps];
  int gang_gap[Gangs];
  int gang_stores[Gangs];
  int gang_pointer;

  // The LSU takes one LSU-path instruction out of the collectors every
  // ServeCycles
  int queued;
  int serve_count;

  int gangs_since_lone;
  int lones_since_gang;
  int longest_store_wait;

  task automatic drive_heads();
    ready = '0;
    gang_ready = '0;
    head = '0;
    head_cta = '0;
    for (int w = 0; w < LoneWarps; w++) begin
      ready[w] = lone_gap[w] == 0;
      head[w] = instruction(alu_left[w] == 0, w);
    end
    for (int g = 0; g < Gangs; g++) begin
      gang_ready[GangBase+g] = gang_gap[g] == 0;
      head[GangBase+g] = instruction(1'b1, GangBase + g);
    end
    ord_held = 4'(queued);
    backlog = queued != 0;
  endtask

  // The decoder holds a gang's store while the slice shows its share full,
  // and claims the slice for a held gang that has starved. A gang that has
  // starved goes ahead of starving lone warps, the others wait for them.
  task automatic drive_gang();
    slot_vec_t open;
    slot_vec_t urgent;
    slot_vec_t request;
    gang_held = gang_ready & {MaxSlots{ord_full}};
    gang_held_here = gang_held != '0;
    ord_claim = (gang_held & gang_starve) != '0;
    open = gang_ready & ~gang_held & {MaxSlots{take}};
    urgent = open & gang_starve;
    request = (urgent != '0) ? urgent : (starve ? '0 : open);
    gang = '0;
    for (int n = 0; n < Gangs; n++) begin
      int g = (gang_pointer + n) % Gangs;
      if (!gang.valid && request[GangBase+g]) begin
        gang = instruction(1'b1, GangBase + g);
        gang.valid = 1'b1;
        gang.group = smask_t'(4'hf);
      end
    end
  endtask

  function automatic bit lone_starved();
    for (int w = 0; w < LoneWarps; w++) begin
      if (store_wait[w] >= StarveCycles + Margin) return 1;
    end
    return 0;
  endfunction

  // What enters the issue stage at the coming edge, and the checks of the
  // turns: once a lone store has starved, at most one gang store enters
  // before the next lone store, and a claiming gang lets at most one lone
  // store in before its own
  task automatic take_entries();
    if (gang.valid) begin
      int g = int'(gang.slot) - GangBase;
      if (lone_starved()) begin
        gangs_since_lone++;
        check($sformatf("at most one gang store before the next starved lone store (%0d)",
                        gangs_since_lone), gangs_since_lone <= 1);
      end
      lones_since_gang = 0;
      gang_stores[g]++;
      gang_gap[g] = GangGap;
      gang_pointer = (g + 1) % Gangs;
    end else if (pick_valid) begin
      int w = int'(pick_slot);
      check("pick of a lone warp", w < LoneWarps);
      if (w < LoneWarps) begin
        if (alu_left[w] == 0) begin
          if (ord_claim) begin
            lones_since_gang++;
            check($sformatf("at most one lone store while a gang claims (%0d)", lones_since_gang),
                  lones_since_gang <= 1);
          end
          gangs_since_lone = 0;
          check($sformatf("lone warp %0d store waited %0d cycles, at most %0d", w, store_wait[w],
                          LoneBound), store_wait[w] <= LoneBound);
          if (store_wait[w] > longest_store_wait) longest_store_wait = store_wait[w];
          store_wait[w] = 0;
          lone_stores[w]++;
          alu_left[w] = AluRun;
        end else begin
          alu_left[w]--;
        end
        lone_gap[w] = 1;
      end
    end
    if (issue.valid && lsu_path(issue.dec.pipe, issue.dec.op)) queued++;
  endtask

  task automatic advance();
    for (int w = 0; w < LoneWarps; w++) begin
      if (ready[w] && alu_left[w] == 0 && !(pick_valid && !gang.valid && int'(pick_slot) == w)) begin
        store_wait[w]++;
      end
      if (lone_gap[w] > 0 && !(pick_valid && !gang.valid && int'(pick_slot) == w)) lone_gap[w]--;
    end
    for (int g = 0; g < Gangs; g++) begin
      if (gang_gap[g] > 0 && !(gang.valid && int'(gang.slot) == GangBase + g)) gang_gap[g]--;
    end
    serve_count++;
    if (serve_count == ServeCycles) begin
      serve_count = 0;
      if (queued > 0) queued--;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    // Decode shows a new head a cycle before the warp is ready
    for (int w = 0; w < LoneWarps; w++) begin
      alu_left[w] = w;
      lone_gap[w] = 1;
      store_wait[w] = 0;
      lone_stores[w] = 0;
    end
    for (int g = 0; g < Gangs; g++) begin
      gang_gap[g] = 0;
      gang_stores[g] = 0;
    end
    gang_pointer = 0;
    queued = 0;
    serve_count = 0;
    gangs_since_lone = 0;
    lones_since_gang = 0;
    longest_store_wait = 0;
    sched_inputs_at_rest();

    repeat (4) @(negedge clk);
    rst_ni = 1'b1;

    for (int n = 0; n < RunCycles; n++) begin
      @(negedge clk);
      cycle++;
      drive_heads();
      #1;
      drive_gang();
      #1;
      take_entries();
      advance();
      check("no stall with every collector free", !stalled);
    end

    for (int w = 0; w < LoneWarps; w++) begin
      check($sformatf("lone warp %0d stored (%0d stores)", w, lone_stores[w]), lone_stores[w] >= 20);
    end
    for (int g = 0; g < Gangs; g++) begin
      check($sformatf("gang %0d stored (%0d stores)", g, gang_stores[g]), gang_stores[g] >= 20);
    end
    $display("sched turns: longest lone store wait %0d cycles (bound %0d)", longest_store_wait,
             LoneBound);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "scheduler turns test failed");
    $finish(0);
  end

endmodule
