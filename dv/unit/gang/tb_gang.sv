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
  cta_vec_t                   cta_dead;
  ord_req_t   [MaxSlices-1:0] ord_req;
  logic                       lsu_ready;
  logic       [MaxSlices-1:0] event_credit = '0;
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
      .cta_dead_i   (cta_dead),
      .ord_req_i    (ord_req),
      .lsu_ready_i  (lsu_ready),
      .event_credit_i(event_credit),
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
        ord_req[s].lsu[t] = pending[s][t];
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

  int owner_of[MaxWarps];

  task automatic init_warp(int s, int t, int cta, gang_e gang, smask_t members, logic [7:0] live,
                           bit live_now = 1'b1);
    warp_init = '0;
    warp_init.valid = 1'b1;
    warp_init.warp = warp_id(slice_t'(s), slot_t'(t));
    warp_init.cta = cta_t'(cta);
    warp_init.live = live;
    warp_init.gang = gang;
    warp_init.members = members;
    warp_init.pc = 32'h100;
    owner_of[warp_id(slice_t'(s), slot_t'(t))] = cta;
    @(posedge clk);
    #1;
    warp_init = '0;
    if (live_now) warp_live[warp_id(slice_t'(s), slot_t'(t))] = 1'b1;
  endtask

  task automatic idle(int n);
    repeat (n) @(posedge clk);
    #1;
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

  function automatic void expect_no_error(string name);
    check(err.valid == 1'b0 && kill_req == '0, {name, ": table parity error reported"});
  endfunction

  task automatic clear_live();
    warp_live = '0;
    idle(2);
  endtask

  task automatic run_formation();
    // Gang of four, members one per cycle
    init_warp(0, 0, 1, GangFour, 4'b1111, 8'hff);
    expect_gang("four, first member", 0, 4'b0001, GangFour, 1'b0);
    init_warp(1, 0, 1, GangFour, 4'b1111, 8'hff);
    init_warp(2, 0, 1, GangFour, 4'b1111, 8'hff);
    expect_gang("four, third member", 0, 4'b0111, GangFour, 1'b0);
    init_warp(3, 0, 1, GangFour, 4'b1111, 8'hff);
    expect_gang("four, joined", 0, 4'b1111, GangFour, 1'b1);

    // Two gangs of two on slot 1, interleaved
    init_warp(0, 1, 2, GangTwo, 4'b0011, 8'hff);
    init_warp(2, 1, 2, GangTwo, 4'b1100, 8'hff);
    expect_gang("pair low, forming", 1, 4'b0001, GangTwo, 1'b0);
    expect_gang("pair high, forming", 1, 4'b0100, GangTwo, 1'b0);
    init_warp(1, 1, 2, GangTwo, 4'b0011, 8'hff);
    expect_gang("pair low, joined", 1, 4'b0011, GangTwo, 1'b1);
    expect_gang("pair high, still forming", 1, 4'b0100, GangTwo, 1'b0);
    init_warp(3, 1, 2, GangTwo, 4'b1100, 8'h0f);
    expect_gang("pair high with a partial member, joined", 1, 4'b1100, GangTwo, 1'b1);

    // Pauses between members keep the gang forming
    init_warp(0, 2, 3, GangFour, 4'b1111, 8'hff);
    idle(3);
    expect_gang("four after a pause", 2, 4'b0001, GangFour, 1'b0);
    init_warp(1, 2, 3, GangFour, 4'b1111, 8'hff);
    init_warp(2, 2, 3, GangFour, 4'b1111, 8'hff);
    idle(5);
    expect_gang("four, three of four after a pause", 2, 4'b0111, GangFour, 1'b0);
    init_warp(3, 2, 3, GangFour, 4'b1111, 8'h01);
    expect_gang("four, joined after pauses", 2, 4'b1111, GangFour, 1'b1);

    // Liveness that trails the init does not drop a member
    init_warp(0, 3, 4, GangTwo, 4'b0011, 8'hff, 1'b0);
    idle(2);
    init_warp(1, 3, 4, GangTwo, 4'b0011, 8'hff, 1'b0);
    idle(3);
    expect_gang("pair joined before its members are live", 3, 4'b0011, GangTwo, 1'b1);
    warp_live[warp_id(2'd0, 5'd3)] = 1'b1;
    warp_live[warp_id(2'd1, 5'd3)] = 1'b1;
    idle(2);
    expect_gang("pair live", 3, 4'b0011, GangTwo, 1'b1);

    // A member with no thread left leaves, the rest stays joined
    warp_live[warp_id(2'd3, 5'd0)] = 1'b0;
    idle(1);
    expect_alone("member left", 3, 0);
    expect_gang("rest of the four", 0, 4'b0111, GangFour, 1'b1);

    // All members gone: the entry frees, a new gang can form on the slot
    warp_live[warp_id(2'd0, 5'd0)] = 1'b0;
    warp_live[warp_id(2'd1, 5'd0)] = 1'b0;
    warp_live[warp_id(2'd2, 5'd0)] = 1'b0;
    idle(1);
    for (int s = 0; s < NumSlices; s++) expect_alone("gang ended", s, 0);
    init_warp(2, 0, 5, GangTwo, 4'b1100, 8'hff);
    init_warp(3, 0, 5, GangTwo, 4'b1100, 8'hff);
    expect_gang("new pair on a freed slot", 0, 4'b1100, GangTwo, 1'b1);

    // A kill removes the CTA's gangs only
    kill.valid = 1'b1;
    kill.cta   = 4'd2;
    idle(1);
    kill = '0;
    for (int s = 0; s < NumSlices; s++) expect_alone("killed", s, 1);
    expect_gang("other CTA survives the kill", 0, 4'b1100, GangTwo, 1'b1);

    // A member placed in its CTA's kill cycle leaves no forming entry, so a
    // later pair of that CTA number on the slot joins with both members
    kill.valid = 1'b1;
    kill.cta   = 4'd7;
    init_warp(3, 1, 7, GangFour, 4'b1111, 8'hff, 1'b0);
    kill = '0;
    idle(2);
    expect_alone("member placed in its kill cycle", 3, 1);
    init_warp(2, 1, 7, GangTwo, 4'b1100, 8'hff);
    init_warp(3, 1, 7, GangTwo, 4'b1100, 8'hff);
    expect_gang("pair after a kill-cycle member, joined", 1, 4'b1100, GangTwo, 1'b1);
    warp_live[warp_id(2'd2, 5'd1)] = 1'b0;
    warp_live[warp_id(2'd3, 5'd1)] = 1'b0;
    idle(2);

    // Lone warps never join
    init_warp(1, 1, 6, GangOne, 4'b0010, 8'hff);
    idle(1);
    expect_alone("lone warp", 1, 1);
    expect_no_error("formation");
    clear_live();
  endtask

  // ---------------------------------------------------------------------------
  // Table parity: a flipped bit in any entry bit kills exactly the owner
  // ---------------------------------------------------------------------------

  // valid, forming, joined, width, expected, members, seen and parity
  localparam int EntryBits = 18;

  int records;
  cta_t record_cta;
  logic [MaxCtas-1:0] kills_seen;

  always @(posedge clk) begin
    if (rst_ni && err.valid) begin
      records++;
      record_cta <= err.rec.cta;
      check(err.irq && err.rec.cls == ErrTableParity, "parity record class and interrupt");
    end
    if (rst_ni) kills_seen <= kills_seen | kill_req;
  end

  // Flip bit b of the entry at pair p, slot t for one cycle
  task automatic flip_entry(int p, int t, int b);
    logic [EntryBits-1:0] value;
    case ({
      p[0], 2'(t)
    })
      3'd0: value = dut.g_pair[0].g_slot[0].entry_q;
      3'd1: value = dut.g_pair[0].g_slot[1].entry_q;
      3'd4: value = dut.g_pair[1].g_slot[0].entry_q;
      default: value = dut.g_pair[1].g_slot[1].entry_q;
    endcase
    value[b] = !value[b];
    case ({
      p[0], 2'(t)
    })
      3'd0: force dut.g_pair[0].g_slot[0].entry_q = value;
      3'd1: force dut.g_pair[0].g_slot[1].entry_q = value;
      3'd4: force dut.g_pair[1].g_slot[0].entry_q = value;
      default: force dut.g_pair[1].g_slot[1].entry_q = value;
    endcase
    @(posedge clk);
    #1;
    case ({
      p[0], 2'(t)
    })
      3'd0: release dut.g_pair[0].g_slot[0].entry_q;
      3'd1: release dut.g_pair[0].g_slot[1].entry_q;
      3'd4: release dut.g_pair[1].g_slot[0].entry_q;
      default: release dut.g_pair[1].g_slot[1].entry_q;
    endcase
  endtask

  task automatic run_parity();
    for (int b = 0; b < EntryBits; b++) begin
      int p = b % 2;
      int t = (b / 2) % 2;
      int owner = 8 + b % 8;
      int other = 1 + b % 6;
      smask_t members = (p == 0) ? 4'b0011 : 4'b1100;
      // The victim pair and another CTA's pair on the other slot
      init_warp(2 * p, t, owner, GangTwo, members, 8'hff);
      init_warp(2 * p + 1, t, owner, GangTwo, members, 8'hff);
      init_warp(2 * p, 1 - t, other, GangTwo, members, 8'hff);
      init_warp(2 * p + 1, 1 - t, other, GangTwo, members, 8'hff);
      idle(2);
      records = 0;
      kills_seen = '0;
      flip_entry(p, t, b);
      idle(4);
      check(records == 1, $sformatf("bit %0d: %0d parity records", b, records));
      check(record_cta == cta_t'(owner), $sformatf("bit %0d: record names CTA %0d", b, record_cta));
      check(kills_seen == (MaxCtas'(1) << owner), $sformatf(
            "bit %0d: kill requests %h for owner %0d", b, kills_seen, owner));
      expect_gang($sformatf("bit %0d: other CTA's gang", b), 1 - t, members, GangTwo, 1'b1);

      // The unit that owns kills does it, and the entry is cleared
      kill.valid = 1'b1;
      kill.cta   = cta_t'(owner);
      idle(1);
      kill = '0;
      for (int s = 2 * p; s < 2 * p + 2; s++) expect_alone($sformatf("bit %0d: killed", b), s, t);
      kill.valid = 1'b1;
      kill.cta   = cta_t'(other);
      idle(1);
      kill = '0;
      clear_live();
      check(records == 1 && kills_seen == (MaxCtas'(1) << owner), $sformatf(
            "bit %0d: a record or kill after the kill", b));
    end

    // A flip in a free entry has no owner to kill
    records = 0;
    kills_seen = '0;
    flip_entry(1, 1, EntryBits - 1);
    idle(4);
    check(records == 0 && kills_seen == '0, "flip in a free entry reported");
  endtask

  // Groups of a dead CTA are never granted, the others go on
  task automatic run_dead_arbiter();
    int dead_grants = 0;
    int live_grants = 0;
    for (int s = 0; s < NumSlices; s++) init_warp(s, 2, 9, GangOne, smask_t'(1 << s), 8'hff);
    clear_live();
    cta_dead[9] = 1'b1;
    for (int s = 0; s < NumSlices; s++) begin
      for (int t = 0; t < NumSlots; t++) pending[s][t] = 1'b0;
    end
    for (int t = 0; t < NumSlots; t++) slot_layout[t] = 0;
    for (int n = 0; n < 500; n++) begin
      add_work(50);
      drive_req();
      lsu_ready = 1'b1;
      @(posedge clk);
      #1;
      if (ord_gnt.valid) begin
        bit dead = 1'b0;
        for (int s = 0; s < NumSlices; s++) begin
          if (ord_gnt.group[s] && owner_of[warp_id(slice_t'(s), ord_gnt.slot)] == 9) dead = 1'b1;
        end
        if (dead) dead_grants++;
        else live_grants++;
        for (int s = 0; s < NumSlices; s++) if (ord_gnt.group[s]) pending[s][ord_gnt.slot] = 1'b0;
      end
    end
    check(dead_grants == 0, $sformatf("%0d grants of a dead CTA", dead_grants));
    check(live_grants > 200, $sformatf("only %0d grants of live CTAs", live_grants));
    cta_dead  = '0;
    lsu_ready = 1'b0;
    idle(2);
  endtask

  // ---------------------------------------------------------------------------
  // Event credits and the credit claim
  // ---------------------------------------------------------------------------

  // Request kinds of the collector stand-in
  localparam int KindMemory = 0;
  localparam int KindBranch = 1;
  localparam int KindExit = 2;
  localparam int Credits = 4;
  localparam int ClaimLimit = 16;

  int pend_kind[NumSlices][NumSlots];
  int credits_model[NumSlices];
  int credit_due[NumSlices][$];
  int return_delay = 6;
  int credit_cycle = 0;
  int claim_slice_floor_hits = 0;
  bit claim_before;

  function automatic void drive_kind_req();
    ord_req = '0;
    for (int s = 0; s < NumSlices; s++) begin
      for (int t = 0; t < NumSlots; t++) begin
        ord_req[s].ready[t]  = pending[s][t];
        ord_req[s].lsu[t]    = pending[s][t] && pend_kind[s][t] != KindBranch;
        ord_req[s].credit[t] = pending[s][t] && pend_kind[s][t] != KindMemory;
        ord_req[s].group[t]  = pend_group[s][t];
      end
    end
  endfunction

  // One credit per slice and cycle comes back, the oldest due first
  function automatic void drive_returns();
    event_credit = '0;
    for (int s = 0; s < NumSlices; s++) begin
      if (credit_due[s].size() > 0 && credit_due[s][0] <= credit_cycle) begin
        void'(credit_due[s].pop_front());
        event_credit[s] = 1'b1;
        credits_model[s]++;
      end
    end
  endfunction

  // A grant against the requests, the LSU's ready and the credits of the
  // cycle before, by the testbench's own count
  function automatic void observe_credit_grant(ord_req_t [MaxSlices-1:0] req, logic ready,
                                               output int slot, output smask_t group);
    slot  = -1;
    group = '0;
    if (!ord_gnt.valid) return;
    slot  = int'(ord_gnt.slot);
    group = ord_gnt.group;
    check(group_eligible(req, slot, group), "credit run: grant of a group not requested by every member");
    for (int s = 0; s < NumSlices; s++) begin
      if (!group[s]) continue;
      if (req[s].lsu[slot]) check(ready, "credit run: LSU-path group granted without lsu_ready_i");
      if (req[s].credit[slot]) begin
        check(credits_model[s] > 0, $sformatf("credit run: event group granted in slice %0d without a credit", s));
        credits_model[s]--;
        credit_due[s].push_back(credit_cycle + return_delay);
      end
      check(ord_gnt.credit == req[s].credit[slot], "credit run: grant carries the wrong credit flag");
      pending[s][slot] = 1'b0;
    end
  endfunction

  task automatic credit_reset();
    for (int s = 0; s < NumSlices; s++) begin
      credits_model[s] = Credits;
      credit_due[s].delete();
      for (int t = 0; t < NumSlots; t++) begin
        pending[s][t]   = 1'b0;
        pend_kind[s][t] = KindMemory;
      end
    end
  endtask

  // Lets every credit come back and checks that the arbiter has all four
  task automatic credit_drain(string name);
    ord_req = '0;
    for (int n = 0; n < 40; n++) begin
      drive_returns();
      @(posedge clk);
      #1;
      credit_cycle++;
    end
    event_credit = '0;
    for (int s = 0; s < NumSlices; s++) begin
      check(credits_model[s] == Credits && dut.u_arb.event_credit_q[s] == 3'(Credits),
            $sformatf("%s: slice %0d ends with %0d credits", name, s, dut.u_arb.event_credit_q[s]));
    end
  endtask

  // A branch is granted while the LSU is not ready, a store waits for it
  task automatic run_branch_skips_lsu();
    int slot;
    smask_t group;
    bit branch_seen = 1'b0;
    bit store_seen = 1'b0;
    ord_req_t [MaxSlices-1:0] req;
    credit_reset();
    pending[0][0] = 1'b1;
    pend_group[0][0] = 4'b0001;
    pend_kind[0][0] = KindMemory;
    pending[0][1] = 1'b1;
    pend_group[0][1] = 4'b0001;
    pend_kind[0][1] = KindBranch;
    for (int n = 0; n < 30; n++) begin
      drive_kind_req();
      drive_returns();
      lsu_ready = (n >= 20);
      req = ord_req;
      @(posedge clk);
      #1;
      credit_cycle++;
      observe_credit_grant(req, lsu_ready, slot, group);
      if (slot == 1) begin
        branch_seen = 1'b1;
        check(n < 20, "branch skips the LSU: branch waited for lsu_ready_i");
      end
      if (slot == 0) begin
        store_seen = 1'b1;
        check(n >= 20, "branch skips the LSU: store granted without lsu_ready_i");
      end
    end
    check(branch_seen, "branch skips the LSU: branch never granted");
    check(store_seen, "branch skips the LSU: store never granted once the LSU was ready");
    lsu_ready = 1'b0;
    credit_drain("branch skips the LSU");
  endtask

  // Random kinds and layouts: every grant within the credits, none lost
  task automatic run_credit_random(string name, int cycles, int ready_percent, int delay);
    int slot;
    smask_t group;
    int event_grants = 0;
    ord_req_t [MaxSlices-1:0] req;
    credit_reset();
    return_delay = delay;
    for (int t = 0; t < NumSlots; t++) slot_layout[t] = rand_below(3);
    for (int n = 0; n < cycles; n++) begin
      add_work(50);
      for (int s = 0; s < NumSlices; s++) begin
        for (int t = 0; t < NumSlots; t++) begin
          // the kind is drawn per slot, so gang members agree
          if (pending[s][t] && pend_id[s][t] >= next_id - NumSlices * NumSlots) begin
            pend_kind[s][t] = (pend_id[s][t] % 3 == 0) ? KindMemory :
                (pend_id[s][t] % 3 == 1) ? KindBranch : KindExit;
          end
        end
      end
      for (int t = 0; t < NumSlots; t++) begin
        for (int s = 1; s < NumSlices; s++) begin
          if (pend_group[s][t] == pend_group[0][t] && pending[0][t]) pend_kind[s][t] = pend_kind[0][t];
          if (slot_layout[t] == 1 && s == 3 && pending[2][t]) pend_kind[3][t] = pend_kind[2][t];
        end
      end
      drive_kind_req();
      drive_returns();
      lsu_ready = (rand_below(100) < ready_percent);
      req = ord_req;
      @(posedge clk);
      #1;
      credit_cycle++;
      observe_credit_grant(req, lsu_ready, slot, group);
      if (slot >= 0 && ord_gnt.credit) event_grants++;
      for (int s = 0; s < NumSlices; s++) begin
        check(dut.u_arb.event_credit_q[s] == 3'(credits_model[s]),
              $sformatf("%s: slice %0d holds %0d credits, %0d expected", name, s,
                        dut.u_arb.event_credit_q[s], credits_model[s]));
      end
    end
    check(event_grants > cycles / 10, $sformatf("%s: only %0d event grants", name, event_grants));
    $display("%s: %0d event grants in %0d cycles", name, event_grants, cycles);
    lsu_ready = 1'b0;
    credit_drain(name);
  endtask

  // A gang of four branches while lone branches of slices 0 and 1 take
  // every credit as it comes back. The credits return one per cycle, never
  // to both slices at once, so the gang only gets in through its claim.
  task automatic run_gang_claim();
    int slot;
    smask_t group;
    int granted_at = -1;
    int other_in_claim = 0;
    ord_req_t [MaxSlices-1:0] req;
    credit_reset();
    return_delay = 8;
    for (int n = 0; n < 200 && granted_at < 0; n++) begin
      for (int t = 1; t < NumSlots; t++) begin
        for (int s = 0; s < 2; s++) begin
          pending[s][t] = 1'b1;
          pend_group[s][t] = smask_t'(1 << s);
          pend_kind[s][t] = KindBranch;
        end
      end
      // the gang arrives once the lone branches have taken the credits
      if (n == 10) begin
        for (int s = 0; s < NumSlices; s++) begin
          pending[s][0] = 1'b1;
          pend_group[s][0] = 4'b1111;
          pend_kind[s][0] = KindBranch;
        end
      end
      drive_kind_req();
      drive_returns();
      lsu_ready = 1'b1;
      req = ord_req;
      claim_before = dut.u_arb.credit_claim_q;
      @(posedge clk);
      #1;
      credit_cycle++;
      observe_credit_grant(req, lsu_ready, slot, group);
      if (slot == 0 && n >= 10) granted_at = n - 10;
      if (slot > 0 && claim_before && (credits_model[0] < 1 || credits_model[1] < 1)) begin
        other_in_claim++;
      end
    end
    $display("gang claim: gang of four granted after %0d cycles", granted_at);
    check(granted_at >= 0 && granted_at <= ClaimLimit + return_delay + 2 + NumCand + 4,
          $sformatf("gang claim: gang of four granted after %0d cycles", granted_at));
    check(other_in_claim == 0, "gang claim: lone branch took the last credit of a claimed slice");
    for (int t = 1; t < NumSlots; t++) begin
      pending[0][t] = 1'b0;
      pending[1][t] = 1'b0;
    end
    credit_drain("gang claim");
  endtask

  // An exit pair in slices 0 and 1 holds the claim, then the LSU input
  // closes. Lone branches in slices 0 and 1 must still be granted, up to the
  // credit kept for the claim.
  task automatic run_claim_lsu_closed();
    int slot;
    smask_t group;
    int phase_grants = 0;
    int claimed_at = -1;
    ord_req_t [MaxSlices-1:0] req;
    credit_reset();
    return_delay = 8;
    for (int n = 0; n < 300; n++) begin
      if (n == 10) begin
        pending[0][0] = 1'b1;
        pending[1][0] = 1'b1;
        pend_group[0][0] = 4'b0011;
        pend_group[1][0] = 4'b0011;
        pend_kind[0][0] = KindExit;
        pend_kind[1][0] = KindExit;
      end
      for (int t = 1; t < NumSlots; t++) begin
        for (int s = 0; s < 2; s++) begin
          if (!pending[s][t]) begin
            pending[s][t] = 1'b1;
            pend_group[s][t] = smask_t'(1 << s);
            pend_kind[s][t] = KindBranch;
          end
        end
      end
      drive_kind_req();
      drive_returns();
      // the LSU input closes for good once the pair has claimed
      lsu_ready = (claimed_at < 0);
      req = ord_req;
      claim_before = dut.u_arb.credit_claim_q;
      @(posedge clk);
      #1;
      credit_cycle++;
      observe_credit_grant(req, lsu_ready, slot, group);
      if (claim_before && slot > 0 && (credits_model[0] < 1 || credits_model[1] < 1)) begin
        claim_slice_floor_hits++;
      end
      if (claimed_at < 0 && dut.u_arb.credit_claim_q) claimed_at = n;
      if (claimed_at >= 0) begin
        check(slot != 0, "claim with the LSU closed: exit pair granted without lsu_ready_i");
        if (slot > 0) phase_grants++;
      end
    end
    $display("claim with the LSU closed: claim at %0d, %0d lone branches granted after it", claimed_at,
             phase_grants);
    check(claimed_at >= 0, "claim with the LSU closed: the exit pair never claimed");
    check(phase_grants > 50, $sformatf("claim with the LSU closed: only %0d lone branches granted",
                                       phase_grants));
    check(claim_slice_floor_hits == 0, "claim with the LSU closed: claimed slice gave up its last credit");
    check(dut.u_arb.credit_claim_q, "claim with the LSU closed: claim dropped before its grant");

    // reopen: the pair is granted and the claim ends
    for (int t = 1; t < NumSlots; t++) begin
      pending[0][t] = 1'b0;
      pending[1][t] = 1'b0;
    end
    for (int n = 0; n < 20; n++) begin
      drive_kind_req();
      drive_returns();
      lsu_ready = 1'b1;
      req = ord_req;
      @(posedge clk);
      #1;
      credit_cycle++;
      observe_credit_grant(req, lsu_ready, slot, group);
    end
    check(!pending[0][0] && !pending[1][0], "claim with the LSU closed: exit pair not granted once open");
    check(!dut.u_arb.credit_claim_q, "claim with the LSU closed: claim held after its grant");
    lsu_ready = 1'b0;
    credit_drain("claim with the LSU closed");
  endtask

  initial begin
    warp_init = '0;
    kill      = '0;
    cta_dead  = '0;
    ord_req   = '0;
    lsu_ready = 1'b0;
    warp_live = '0;
    br_res    = '0;
    repeat (3) @(posedge clk);
    rst_ni = 1'b1;
    @(posedge clk);
    #1;

    run_formation();
    run_parity();
    run_dead_arbiter();

    run_arbiter("arbiter, full load", 2000, 60, 100);
    run_arbiter("arbiter, light load", 2000, 5, 100);
    run_arbiter("arbiter, LSU stalls", 2000, 40, 50);
    run_arbiter("arbiter, LSU never ready", 300, 60, 0);

    run_branch_skips_lsu();
    run_credit_random("credits, LSU always ready", 3000, 100, 4);
    run_credit_random("credits, LSU stalls, slow returns", 3000, 40, 9);
    run_gang_claim();
    run_claim_lsu_closed();

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
