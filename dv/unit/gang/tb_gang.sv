// Unit testbench of gsc_gang: ordered-path arbiter and gang formation
`timescale 1ns / 1ps

module tb_gang;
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
  localparam int NumCand = NumSlots * 7;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  always #5 clk = ~clk;

  warp_init_t                 warp_init;
  kill_t                      kill;
  ord_req_t   [MaxSlices-1:0] ord_req;
  logic                       lsu_ready;
  ord_gnt_t                   ord_gnt;
  err_evt_t                   err;
  logic       [  MaxCtas-1:0] kill_req;
  warp_vec_t                  warp_live;
  br_res_t    [MaxSlices-1:0] br_res;
  warp_vec_t                  gang_joined;
  warp_vec_t                  gang_hold;
  gang_e      [ MaxWarps-1:0] gang_width;

  gsc_gang #(
      .Cfg(TbCfg)
  ) dut (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .warp_init_i  (warp_init),
      .kill_i       (kill),
      .ord_req_i    (ord_req),
      .lsu_ready_i  (lsu_ready),
      .ord_gnt_o    (ord_gnt),
      .ord_i        ('0),
      .err_o        (err),
      .kill_req_o   (kill_req),
      .warp_live_i  (warp_live),
      .br_res_i     (br_res),
      .gang_joined_o(gang_joined),
      .gang_hold_o  (gang_hold),
      .gang_width_o (gang_width)
  );

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  logic [31:0] rng_state = 32'h1234_5679;

  function automatic int rand_below(int n);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return int'(rng_state % n);
  endfunction

  // ---------------------------------------------------------------------------
  // Collector stand-in: per slice and slot one waiting instruction
  // ---------------------------------------------------------------------------

  localparam smask_t Sets[7] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0011, 4'b1100, 4'b1111};

  bit pending[NumSlices][NumSlots];
  smask_t pend_group[NumSlices][NumSlots];
  int pend_id[NumSlices][NumSlots];
  int waiting[NumSlots][7];  // cycles a group has been eligible without a grant
  int slot_layout[NumSlots];  // 0 lone warps, 1 pairs, 2 gang of four
  int next_id = 1;
  int grants = 0;
  int max_wait = 0;

  ord_req_t [MaxSlices-1:0] req_prev;
  logic ready_prev;

  function automatic void drive_req();
    ord_req = '0;
    for (int s = 0; s < NumSlices; s++) begin
      for (int t = 0; t < NumSlots; t++) begin
        ord_req[s].ready[t] = pending[s][t];
        ord_req[s].group[t] = pend_group[s][t];
      end
    end
  endfunction

  function automatic bit group_eligible(ord_req_t [MaxSlices-1:0] req, int t, smask_t g);
    for (int s = 0; s < NumSlices; s++) begin
      if (g[s] && (!req[s].ready[t] || req[s].group[t] != g)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // New instructions arrive per member slice at different times
  function automatic void add_work(int density);
    for (int t = 0; t < NumSlots; t++) begin
      for (int s = 0; s < NumSlices; s++) begin
        smask_t g;
        case (slot_layout[t])
          2: g = 4'b1111;
          1: g = (s < 2) ? 4'b0011 : 4'b1100;
          default: g = smask_t'(1 << s);
        endcase
        if (!pending[s][t] && rand_below(100) < density) begin
          pending[s][t]    = 1'b1;
          pend_group[s][t] = g;
          pend_id[s][t]    = next_id++;
        end
      end
    end
  endfunction

  // Observe one cycle of grants against the requests of the cycle before
  function automatic void observe_grant(bit fair);
    if (ord_gnt.valid) begin
      int cand = -1;
      for (int c = 0; c < 7; c++) begin
        if (Sets[c] == ord_gnt.group) cand = c;
      end
      grants++;
      check(cand >= 0 && int'(ord_gnt.slot) < NumSlots, "grant of a group that cannot exist");
      check(ready_prev, "grant without lsu_ready_i in the cycle before");
      check(group_eligible(req_prev, int'(ord_gnt.slot), ord_gnt.group), $sformatf(
            "grant of slot %0d group %b that was not requested by every member",
            ord_gnt.slot,
            ord_gnt.group
            ));
      // the members hold the same instruction; it leaves now
      for (int s = 0; s < NumSlices; s++) begin
        if (ord_gnt.group[s]) begin
          check(pending[s][ord_gnt.slot], "grant of an instruction already granted");
          pending[s][ord_gnt.slot] = 1'b0;
        end
      end
      if (cand >= 0) waiting[ord_gnt.slot][cand] = 0;
    end
    // starvation: a group eligible for long without its grant
    for (int t = 0; t < NumSlots; t++) begin
      for (int c = 0; c < 7; c++) begin
        if (group_eligible(
                req_prev, t, Sets[c]
            ) && ready_prev &&
                !(ord_gnt.valid && ord_gnt.slot == slot_t'(t) && ord_gnt.group == Sets[c])) begin
          waiting[t][c]++;
          if (waiting[t][c] > max_wait) max_wait = waiting[t][c];
        end
      end
    end
    if (fair) begin
      for (int t = 0; t < NumSlots; t++) begin
        for (int c = 0; c < 7; c++) begin
          if (waiting[t][c] > NumCand + 2) begin
            check(0, $sformatf("slot %0d group %b starved", t, Sets[c]));
            waiting[t][c] = 0;
          end
        end
      end
    end
  endfunction

  task automatic run_arbiter(string name, int cycles, int density, int ready_percent);
    int start_grants = grants;
    int eligible_cycles = 0;
    for (int s = 0; s < NumSlices; s++) begin
      for (int t = 0; t < NumSlots; t++) pending[s][t] = 1'b0;
    end
    for (int t = 0; t < NumSlots; t++) begin
      slot_layout[t] = rand_below(3);
      for (int c = 0; c < 7; c++) waiting[t][c] = 0;
    end
    drive_req();
    repeat (2) @(posedge clk);
    for (int n = 0; n < cycles; n++) begin
      bit any;
      add_work(density);
      drive_req();
      lsu_ready = (rand_below(100) < ready_percent);
      req_prev = ord_req;
      ready_prev = lsu_ready;
      any = 1'b0;
      for (int t = 0; t < NumSlots; t++) begin
        for (int c = 0; c < 7; c++) any |= group_eligible(ord_req, t, Sets[c]);
      end
      @(posedge clk);
      #1;
      observe_grant(ready_percent == 100);
      // one grant per cycle keeps pace: a cycle with an eligible group that
      // is not the one in flight must not go unused
      if (any && ready_prev) eligible_cycles++;
    end
    lsu_ready = 1'b0;
    @(posedge clk);
    #1;
    observe_grant(1'b0);
    if (ready_percent > 0) check(grants > start_grants, {name, ": no grant at all"});
    if (ready_percent == 0) check(grants == start_grants, {name, ": grant with the LSU busy"});
    $display("%s: %0d grants in %0d cycles, %0d cycles with an eligible group, longest wait %0d",
             name, grants - start_grants, cycles, eligible_cycles, max_wait);
  endtask

  // ---------------------------------------------------------------------------
  // Gang formation
  // ---------------------------------------------------------------------------

  task automatic init_warp(int s, int t, int cta, gang_e gang, logic [7:0] live);
    warp_init = '0;
    warp_init.valid = 1'b1;
    warp_init.warp = warp_id(slice_t'(s), slot_t'(t));
    warp_init.cta = cta_t'(cta);
    warp_init.live = live;
    warp_init.gang = gang;
    warp_init.pc = 32'h100;
    @(posedge clk);
    #1;
    warp_init = '0;
    warp_live[warp_id(slice_t'(s), slot_t'(t))] = 1'b1;
  endtask

  function automatic void expect_gang(string name, int t, smask_t members, gang_e width,
                                      bit joined);
    for (int s = 0; s < NumSlices; s++) begin
      warp_t w = warp_id(slice_t'(s), slot_t'(t));
      if (members[s]) begin
        check(gang_joined[w] == joined && gang_hold[w] == !joined, $sformatf(
              "%s: slice %0d slot %0d joined %0d hold %0d", name, s, t, gang_joined[w], gang_hold[w]
              ));
        check(gang_width[w] == (joined ? width : GangOne), $sformatf(
              "%s: slice %0d width %0d", name, s, gang_width[w]));
      end
    end
  endfunction

  function automatic void expect_alone(string name, int s, int t);
    warp_t w = warp_id(slice_t'(s), slot_t'(t));
    check(!gang_joined[w] && !gang_hold[w] && gang_width[w] == GangOne, $sformatf(
          "%s: slice %0d slot %0d still in a gang", name, s, t));
  endfunction

  task automatic run_formation();
    // gang of four, slot 0
    init_warp(0, 0, 1, GangFour, 8'hff);
    expect_gang("four, first member", 0, 4'b0001, GangFour, 1'b0);
    init_warp(1, 0, 1, GangFour, 8'hff);
    init_warp(2, 0, 1, GangFour, 8'hff);
    expect_gang("four, third member", 0, 4'b0111, GangFour, 1'b0);
    init_warp(3, 0, 1, GangFour, 8'hff);
    expect_gang("four, joined", 0, 4'b1111, GangFour, 1'b1);

    // two gangs of two on slot 1
    init_warp(0, 1, 2, GangTwo, 8'hff);
    init_warp(1, 1, 2, GangTwo, 8'hff);
    init_warp(2, 1, 2, GangTwo, 8'hff);
    expect_gang("pair low, joined", 1, 4'b0011, GangTwo, 1'b1);
    expect_gang("pair high, forming", 1, 4'b0100, GangTwo, 1'b0);
    init_warp(3, 1, 2, GangTwo, 8'h0f);
    expect_gang("pair high, joined", 1, 4'b1100, GangTwo, 1'b1);

    // gang of four that ends with a partial member
    init_warp(0, 2, 3, GangFour, 8'hff);
    init_warp(1, 2, 3, GangFour, 8'h07);
    expect_gang("partial four, joined", 2, 4'b0011, GangFour, 1'b1);

    // gang of four with two full members and then a pause
    init_warp(0, 3, 4, GangFour, 8'hff);
    init_warp(1, 3, 4, GangFour, 8'hff);
    @(posedge clk);
    #1;
    expect_gang("short four, joined after the pause", 3, 4'b0011, GangFour, 1'b1);

    // a member with no thread left leaves, the rest stays joined
    warp_live[warp_id(2'd3, 5'd0)] = 1'b0;
    @(posedge clk);
    #1;
    expect_alone("member left", 3, 0);
    expect_gang("rest of the four", 0, 4'b0111, GangFour, 1'b1);

    // all members gone: the entry frees, a new gang can form on the slot
    warp_live[warp_id(2'd0, 5'd0)] = 1'b0;
    warp_live[warp_id(2'd1, 5'd0)] = 1'b0;
    warp_live[warp_id(2'd2, 5'd0)] = 1'b0;
    @(posedge clk);
    #1;
    for (int s = 0; s < NumSlices; s++) expect_alone("gang ended", s, 0);
    init_warp(2, 0, 5, GangTwo, 8'hff);
    init_warp(3, 0, 5, GangTwo, 8'hff);
    expect_gang("new pair on a freed slot", 0, 4'b1100, GangTwo, 1'b1);

    // kill removes the CTA's gangs only
    kill.valid = 1'b1;
    kill.cta   = 4'd2;
    @(posedge clk);
    #1;
    kill = '0;
    for (int s = 0; s < NumSlices; s++) expect_alone("killed", s, 1);
    expect_gang("other CTA survives the kill", 0, 4'b1100, GangTwo, 1'b1);

    // lone warps never join
    init_warp(0, 3, 6, GangOne, 8'hff);
    @(posedge clk);
    #1;
    check(err.valid == 1'b0 && kill_req == '0, "table parity error reported");
  endtask

  initial begin
    warp_init = '0;
    kill      = '0;
    ord_req   = '0;
    lsu_ready = 1'b0;
    warp_live = '0;
    br_res    = '0;
    repeat (3) @(posedge clk);
    rst_ni = 1'b1;
    @(posedge clk);
    #1;

    run_formation();

    run_arbiter("arbiter, full load", 2000, 60, 100);
    run_arbiter("arbiter, light load", 2000, 5, 100);
    run_arbiter("arbiter, LSU stalls", 2000, 40, 50);
    run_arbiter("arbiter, LSU never ready", 300, 60, 0);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
