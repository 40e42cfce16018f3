// Decode test of the load split: split-check marking, pair truncation, park
// advances, the halted members of a joined gang and the busy bit of a halted
// warp, and the advances of a warp slot that is placed again
module tb_decode_lsplit;

  import gsc_pkg::*;

  localparam gsc_cfg_t Cfg = GscFullCfg;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  `include "decode_dut.svh"

  // Issue stages of the slices. A stage loads only on decode's take, a gang
  // ahead of a lone pick, and its instruction waits while go is low. A slice
  // in held_slices is given a lone instruction of slot HeldSlot, which holds
  // the slice while its collectors are shown full.
  localparam int HeldSlot = 31;

  logic [MaxSlices-1:0] held_slices = '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stage <= '0;
    end else begin
      for (int s = 0; s < MaxSlices; s++) begin
        if (take[s] && gang[s].valid) begin
          stage[s] <= gang[s];
        end else if (take[s] && pick_valid[s]) begin
          stage[s] <= head[s][pick_slot[s]];
          stage[s].valid <= 1'b1;
        end else if (!take[s] && stage[s].valid && !go[s]) begin
          stage[s] <= stage[s];
        end else if (held_slices[s]) begin
          stage[s] <= '0;
          stage[s].valid <= 1'b1;
          stage[s].slot <= slot_t'(HeldSlot);
          stage[s].group <= smask_t'(1 << s);
        end else begin
          stage[s] <= '0;
        end
      end
    end
  end

  // Decode's take against its rule, sampled at the edge that loads the stages
  int take_cycles = 0;
  int take_mismatches = 0;

  always @(posedge clk) begin
    if (rst_ni) begin
      take_cycles++;
      for (int s = 0; s < MaxSlices; s++) begin
        if (take[s] != (!quiesce && (!stage[s].valid || go[s]))) take_mismatches++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks and stimulus
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;

  task automatic check(string what, bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  localparam pc_t Base = 32'h0000_4000;
  localparam cta_t Cta = 4'd5;
  localparam gmask_t Everyone = 32'hffff_ffff;

  function automatic logic [63:0] make(op_e op, int rd, int ra, int rb, logic [31:0] imm);
    return {1'b0, 7'(op), 6'(rd), 6'(ra), 6'(rb), 6'd0, imm};
  endfunction

  // The ISA's ordered instructions and an opcode no row of the ISA uses
  localparam logic [63:0] Add = {1'b0, 7'(OpAdd), 6'd1, 6'd2, 6'd3, 6'd0, 32'd0};
  localparam logic [63:0] Ffma = {1'b0, 7'(OpFfma), 6'd4, 6'd5, 6'd6, 6'd7, 32'd0};
  localparam logic [63:0] Rcp = {1'b0, 7'(OpRcp), 6'd8, 6'd9, 6'd0, 6'd0, 32'd0};
  localparam logic [63:0] Ldg = {1'b0, 7'(OpLdg), 6'd10, 6'd11, 6'd0, 6'd0, 32'h40};
  localparam logic [63:0] Lds = {1'b0, 7'(OpLds), 6'd10, 6'd11, 6'd0, 6'd0, 32'h40};
  localparam logic [63:0] Stg = {1'b0, 7'(OpStg), 6'd0, 6'd11, 6'd12, 6'd0, 32'h80};
  localparam logic [63:0] Shfl = {1'b1, 7'(OpShfXor), 6'd13, 6'd14, 6'd0, 6'd0, 32'd8};
  localparam logic [63:0] Bra = {1'b0, 7'(OpBra), 6'd0, 6'd15, 6'd16, 6'd0, 32'h0002_0004};
  localparam logic [63:0] Bar = {1'b0, 7'(OpBar), 6'd0, 6'd0, 6'd0, 6'd0, 32'd0};
  localparam logic [63:0] Exit = {1'b0, 7'(OpExit), 6'd0, 6'd0, 6'd0, 6'd0, 32'd0};
  localparam logic [63:0] Bad = {1'b0, 7'h7f, 6'd0, 6'd0, 6'd0, 6'd0, 32'd0};

  typedef struct {
    bit         seen;
    fetch_adv_t adv;
  } adv_seen_t;

  adv_seen_t last_adv[MaxWarps];

  always @(posedge clk) begin
    if (adv.valid) last_adv[adv.warp] = '{seen: 1'b1, adv: adv};
  end

  // An advance that reaches a warp after its placement and before a pair of
  // its own was fetched belongs to the slot's previous warp. One in the
  // placement cycle itself is harmless, because the placement wins there.
  bit placed_fresh[MaxWarps];
  int stale_advances = 0;

  always @(posedge clk) begin
    if (rst_ni) begin
      if (adv.valid && placed_fresh[adv.warp]) stale_advances++;
      if (fetch.valid) placed_fresh[fetch.warp] = 1'b0;
      if (fetch_odd.valid) placed_fresh[fetch_odd.warp] = 1'b0;
      if (warp_init.valid) placed_fresh[warp_init.warp] = 1'b1;
    end
  end

  task automatic step(int n = 1);
    repeat (n) begin
      @(negedge clk);
      idle();
    end
  endtask

  task automatic place(warp_t w, gang_e gang_width, bit loadsplit_en);
    warp_init.valid = 1'b1;
    warp_init.warp = w;
    warp_init.cta = Cta;
    warp_init.pc = Base;
    warp_init.live = 8'hff;
    warp_init.gang = gang_width;
    warp_init.policy.merge_en = 1'b1;
    warp_init.policy.loadsplit_en = loadsplit_en;
    step();
  endtask

  task automatic send(warp_t w, pc_t pc, logic [63:0] first, logic [63:0] second, gang_e width,
                      gmask_t mask, bit lsplit, bit fill_error = 1'b0);
    fetch = '0;
    fetch.valid = 1'b1;
    fetch.warp = w;
    fetch.pc = pc;
    fetch.count = pc[3] ? 2'd1 : 2'd2;
    fetch.instr[0] = first;
    fetch.instr[1] = second;
    fetch.mask = mask;
    fetch.width = width;
    fetch.lsplit = lsplit;
    if (fill_error) begin
      fetch.fault = 1'b1;
      fetch.resp = AxiSlverr;
      fetch.count = 2'd1;
    end
    last_adv[w].seen = 1'b0;
    step();
    step(3);
  endtask

  // Expected buffer: how many of the pair's instructions were written, the
  // split-check bits, and the advance that followed
  task automatic expect_pair(string what, warp_t w, int written, bit check0, bit check1,
                             pc_t next_pc, bit ctrl, bit park);
    logic [1:0] valid;
    valid = dut.ent_valid_q[w];
    check({what, ": entries written"}, valid == ((written == 0) ? 2'b00 :
                                                 (written == 1) ? 2'b01 : 2'b11));
    if (written >= 1) check({what, ": split-check bit of the first"},
                            dut.ent_dec_q[w][0].lsplit == check0);
    if (written == 2) check({what, ": split-check bit of the second"},
                            dut.ent_dec_q[w][1].lsplit == check1);
    check({what, ": one advance"}, last_adv[w].seen);
    check($sformatf("%s: advance to %h ctrl %0d park %0d (got %h %0d %0d)", what, next_pc, ctrl,
                    park, last_adv[w].adv.next_pc, last_adv[w].adv.ctrl, last_adv[w].adv.park),
          last_adv[w].adv.next_pc == next_pc && last_adv[w].adv.ctrl == ctrl &&
          last_adv[w].adv.park == park);
  endtask

  function automatic warp_t wid(int slice, int slot);
    return warp_id(slice_t'(slice), slot_t'(slot));
  endfunction

  // A joined gang of four at slot t, placed with the given policy
  task automatic place_four(int t, bit loadsplit_en);
    for (int s = 0; s < 4; s++) place(wid(s, t), GangFour, loadsplit_en);
  endtask

  initial begin
    decode_inputs_at_rest();
    for (int w = 0; w < MaxWarps; w++) last_adv[w].seen = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    step();

    // Ganged global loads end their pair with a control advance
    place_four(1, 1'b1);
    send(wid(0, 1), Base, Ldg, Add, GangFour, Everyone, 1'b0);
    expect_pair("ganged load first", wid(0, 1), 1, 1'b1, 1'b0, Base + 8, 1'b1, 1'b0);

    place_four(2, 1'b1);
    send(wid(0, 2), Base, Add, Ldg, GangFour, 32'h0000_ff01, 1'b0);
    expect_pair("ganged load second", wid(0, 2), 2, 1'b0, 1'b1, Base + 16, 1'b1, 1'b0);

    place(wid(2, 3), GangTwo, 1'b1);
    place(wid(3, 3), GangTwo, 1'b1);
    send(wid(2, 3), Base + 8, Ldg, Add, GangTwo, 32'h0000_8001, 1'b0);
    expect_pair("ganged load of a pair at an odd PC", wid(2, 3), 1, 1'b1, 1'b0, Base + 16, 1'b1,
                1'b0);

    // Loads that are not checked: one member with lanes, policy clear,
    // shared memory, a lone warp
    place_four(4, 1'b1);
    send(wid(0, 4), Base, Ldg, Add, GangFour, 32'h00ff_0000, 1'b0);
    expect_pair("ganged load with one member's lanes", wid(0, 4), 2, 1'b0, 1'b0, Base + 16, 1'b0,
                1'b0);

    place_four(5, 1'b0);
    send(wid(0, 5), Base, Ldg, Add, GangFour, Everyone, 1'b0);
    expect_pair("ganged load with the policy clear", wid(0, 5), 2, 1'b0, 1'b0, Base + 16, 1'b0,
                1'b0);

    place_four(6, 1'b1);
    send(wid(0, 6), Base, Lds, Add, GangFour, Everyone, 1'b0);
    expect_pair("ganged shared load", wid(0, 6), 2, 1'b0, 1'b0, Base + 16, 1'b0, 1'b0);

    place(wid(1, 7), GangOne, 1'b1);
    send(wid(1, 7), Base, Ldg, Add, GangOne, 32'h0000_00ff, 1'b0);
    expect_pair("lone global load", wid(1, 7), 2, 1'b0, 1'b0, Base + 16, 1'b0, 1'b0);

    // Load-split members stop in front of every ordered or invalid instruction
    begin
      logic [63:0] stops[$];
      string names[$];
      stops = '{Bra, Shfl, Ldg, Stg, Bar, Exit, Bad};
      names = '{"BRA", "SHFL", "LDG", "STG", "BAR", "EXIT", "invalid"};
      foreach (stops[k]) begin
        warp_t first_w = wid(1, 8 + k);
        warp_t second_w = wid(2, 8 + k);
        place(first_w, GangOne, 1'b1);
        place(second_w, GangOne, 1'b1);
        send(first_w, Base + 32, stops[k], Add, GangOne, 32'h0000_00f0, 1'b1);
        expect_pair({"load-split pair with ", names[k], " first"}, first_w, 0, 1'b0, 1'b0,
                    Base + 32, 1'b0, 1'b1);
        send(second_w, Base + 32, Ffma, stops[k], GangOne, 32'h0000_00f0, 1'b1);
        expect_pair({"load-split pair with ", names[k], " second"}, second_w, 1, 1'b0, 1'b0,
                    Base + 40, 1'b0, 1'b1);
      end
    end

    place(wid(3, 20), GangOne, 1'b1);
    send(wid(3, 20), Base + 8, Shfl, Add, GangOne, 32'h0000_000f, 1'b1);
    expect_pair("load-split single instruction at an odd PC", wid(3, 20), 0, 1'b0, 1'b0, Base + 8,
                1'b0, 1'b1);

    place(wid(3, 21), GangOne, 1'b1);
    send(wid(3, 21), Base, Add, Rcp, GangOne, 32'h0000_000f, 1'b1);
    expect_pair("load-split pair of ALU and SFU work", wid(3, 21), 2, 1'b0, 1'b0, Base + 16, 1'b0,
                1'b0);

    place(wid(3, 22), GangOne, 1'b1);
    send(wid(3, 22), Base + 8, Add, Add, GangOne, 32'h0000_000f, 1'b1, 1'b1);
    expect_pair("load-split pair with a fill error", wid(3, 22), 0, 1'b0, 1'b0, Base + 8, 1'b0,
                1'b1);
    step(4);
    check("fill error of a load-split member leaves no record", !fault.valid);

    // Without the load-split bit the same member pair runs through to the branch
    place(wid(3, 23), GangOne, 1'b1);
    send(wid(3, 23), Base, Add, Bra, GangOne, 32'h0000_000f, 1'b0);
    expect_pair("lone pair with a branch second", wid(3, 23), 2, 1'b0, 1'b0, Base + 16, 1'b1,
                1'b0);

    // A halted leader keeps its gang's pair and fetch eligibility, and its
    // slice issues the gang's instruction with no lanes
    place_four(24, 1'b1);
    send(wid(0, 24), Base, Add, Ffma, GangFour, Everyone, 1'b0);
    lsu_fault.valid = 1'b1;
    lsu_fault.slot = slot_t'(24);
    lsu_fault.group = 4'b0001;
    lsu_fault.cta = Cta;
    step();
    step(2);
    check("halted leader keeps its gang's pair", dut.ent_valid_q[wid(0, 24)] == 2'b11);
    begin
      int issued = 0;
      quiesce = 1'b0;
      for (int k = 0; k < 10 && issued < 2; k++) begin
        @(posedge clk);
        #1;
        if (gang[0].valid && gang[0].slot == slot_t'(24)) begin
          issued++;
          check("halted leader's slice issues with no lanes", gang[0].mask == '0);
          check("other members issue their lanes", gang[1].mask == 8'hff && gang[2].mask == 8'hff &&
                gang[3].mask == 8'hff);
        end
      end
      @(posedge clk);
      #1;
      quiesce = 1'b1;
      check("gang with a halted leader issues its pair", issued == 2);
    end
    step(3);
    check("halted leader's empty buffer stays open to fetch", ibuf_empty[wid(0, 24)]);
    send(wid(0, 24), Base + 16, Add, Add, GangFour, 32'hffff_ff00, 1'b0);
    check("gang pair written into a halted leader's entries", dut.ent_valid_q[wid(0, 24)] == 2'b11);

    // A fault of every member with lanes drops the gang's pair
    place_four(25, 1'b1);
    send(wid(0, 25), Base, Add, Ffma, GangFour, 32'h0000_ffff, 1'b0);
    lsu_fault.valid = 1'b1;
    lsu_fault.slot = slot_t'(25);
    lsu_fault.group = 4'b0011;
    lsu_fault.cta = Cta;
    step();
    step(2);
    check("gang pair dropped when every member with lanes halted",
          dut.ent_valid_q[wid(0, 25)] == 2'b00);

    // A lone warp's halt still drops its entries and closes it to fetch
    place(wid(1, 26), GangOne, 1'b1);
    send(wid(1, 26), Base, Add, Ffma, GangOne, 32'h0000_00ff, 1'b0);
    lsu_fault.valid = 1'b1;
    lsu_fault.slot = slot_t'(26);
    lsu_fault.group = 4'b0010;
    lsu_fault.cta = Cta;
    step();
    step(2);
    check("lone warp's entries dropped at its halt", dut.ent_valid_q[wid(1, 26)] == 2'b00);
    check("halted lone warp closed to fetch", !ibuf_empty[wid(1, 26)]);

    // Precise mode off: the first of two loads faults on AXI after the
    // second has issued. The LSU's halt clears the second load's destination
    // only, so the first one's stays set in the scoreboard, and the halted
    // warp must not keep the core busy (quiesce would never complete).
    begin
      warp_t w = wid(2, 27);
      logic [63:0] first_load = make(OpLdg, 10, 11, 0, 32'h40);
      logic [63:0] second_load = make(OpLdg, 20, 21, 0, 32'h80);
      place(w, GangOne, 1'b0);
      send(w, Base, first_load, second_load, GangOne, 32'h0000_00ff, 1'b0);
      for (int k = 0; k < 2; k++) begin
        int waited = 0;
        while (!ready[2][27] && waited < 20) begin
          step();
          waited++;
        end
        check($sformatf("load %0d ready to issue", k), ready[2][27]);

        // Only slice 2 takes, the others are held by their stages
        held_slices = 4'b1011;
        coll_free_out = 4'b0100;
        @(negedge clk);
        check($sformatf("load %0d: slices 0, 1 and 3 held", k),
              stage[0].valid && stage[1].valid && !stage[2].valid && stage[3].valid);
        quiesce = 1'b0;
        pick_valid[2] = 1'b1;
        pick_slot[2] = slot_t'(27);
        @(negedge clk);
        check($sformatf("load %0d: only slice 2 took", k),
              stage[2].valid && stage[2].slot == slot_t'(27) &&
              stage[0].slot == slot_t'(HeldSlot) && stage[1].slot == slot_t'(HeldSlot) &&
              stage[3].slot == slot_t'(HeldSlot));
        quiesce = 1'b1;
        held_slices = '0;
        coll_free_out = '1;
        pick_valid = '0;
        ord_gnt.valid = 1'b1;
        ord_gnt.slot = slot_t'(27);
        ord_gnt.group = 4'b0100;
        mem_pass[w] = 1'b1;
        @(negedge clk);
        ord_gnt = '0;
        mem_pass = '0;
      end
      step(2);
      check("two loads pending before the fault", dut.sb_q[w][10] && dut.sb_q[w][20]);
      check("warp busy with its loads pending", warp_busy[w]);
      lsu_fault.valid = 1'b1;
      lsu_fault.slot = slot_t'(27);
      lsu_fault.group = 4'b0100;
      lsu_fault.cta = Cta;
      step();
      step(2);
      check("first load's destination left pending by the halt", dut.sb_q[w][10]);
      check("halted warp with a stale pending bit is not busy", !warp_busy[w]);
      cta_freed.valid = 1'b1;
      cta_freed.cta = Cta;
      step();
      cta_freed = '0;
      step(2);
      check("freed CTA clears the stale pending bit", !dut.sb_q[w][10]);
    end

    // Placement against a queued advance
    //
    // The previous warp of slot 28 of slice 1 fetched a pair ending in its
    // exit, and the exit's resolution overtook the advance, which still waits
    // in decode. We place the slot again 1 to 8 cycles after that pair, alone
    // and behind the advances of six other warps, so the placement meets the
    // advance while queued, in its grant cycle and after it has left.
    begin
      warp_t w = wid(1, 28);
      warp_t others[6];
      for (int k = 0; k < 6; k++) others[k] = wid(k % 2 == 0 ? 0 : 2, 28 + k / 2);
      for (int queued = 0; queued < 2; queued++) begin
        for (int delay = 1; delay <= 8; delay++) begin
          int stale_seen;
          stale_seen = stale_advances;
          place(w, GangOne, 1'b0);
          if (queued == 1) begin
            foreach (others[k]) place(others[k], GangOne, 1'b0);
            for (int k = 0; k < 6; k += 2) begin
              fetch = '0;
              fetch.valid = 1'b1;
              fetch.warp = others[k];
              fetch.pc = Base;
              fetch.count = 2'd2;
              fetch.instr[0] = Add;
              fetch.instr[1] = Ffma;
              fetch.mask = 32'h0000_00ff;
              fetch_odd = fetch;
              fetch_odd.warp = others[k+1];
              fetch_odd.pc = Base + 16;
              step();
            end
          end
          fetch = '0;
          fetch.valid = 1'b1;
          fetch.warp = w;
          fetch.pc = Base + 8;
          fetch.count = 2'd1;
          fetch.instr[0] = Exit;
          fetch.mask = 32'h0000_00ff;
          step(delay);
          place(w, GangOne, 1'b0);
          step(10);
          check($sformatf("%s advance dropped by a placement %0d cycles after its pair",
                          queued == 1 ? "queued" : "lone", delay), stale_advances == stale_seen);

          // The new warp's own pair still gets its advance
          send(w, Base, Add, Exit, GangOne, 32'h0000_00ff, 1'b0);
          expect_pair($sformatf("first pair of the placed warp (%0d, %0d)", queued, delay), w, 2,
                      1'b0, 1'b0, Base + 16, 1'b1, 1'b0);
        end
      end
    end

    check($sformatf("take as its rule in every cycle (%0d mismatches in %0d cycles)",
                    take_mismatches, take_cycles), take_cycles > 0 && take_mismatches == 0);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "load-split decode test failed");
    $finish(0);
  end

endmodule
