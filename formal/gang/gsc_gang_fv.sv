// Gang manager at four slices of two slots, driven by a model of its neighbours
module gsc_gang_fv
  import gsc_pkg::*;
#(
    parameter int unsigned ChoiceBits = 128
) (
    input logic                  clk,
    input logic                  rst_ni,
    input logic [ChoiceBits-1:0] choice_i
);

  localparam int unsigned Slices = 4;
  localparam int unsigned Slots = 2;
  localparam int unsigned NumSets = 7;
  localparam smask_t [NumSets-1:0] SliceSets = {
    4'b1111, 4'b1100, 4'b0011, 4'b1000, 4'b0100, 4'b0010, 4'b0001
  };

  // A requesting group waits for at most one grant of every other slot and
  // slice set, counting only cycles in which the LSU is ready
  localparam int unsigned RoundBound = Slots * NumSets - 1;
  localparam int unsigned WaitBits = 5;

  function automatic gsc_cfg_t small_cfg();
    gsc_cfg_t cfg;
    cfg = GscFullCfg;
    cfg.num_slices = Slices;
    cfg.warps_per_slice = Slots;
    return cfg;
  endfunction

  localparam gsc_cfg_t Cfg = small_cfg();

  typedef struct packed {
    logic                              start;
    logic                              start_slot;
    logic [1:0]                        start_width;
    logic [1:0]                        start_slice;
    logic                              start_cta;
    logic                              send;
    logic [1:0]                        send_slice;
    logic [Slices-1:0][Slots-1:0]      live_rise;
    logic [Slices-1:0][Slots-1:0]      live_fall;
    logic [2:0]                        kill;
    logic                              kill_cta;
    logic                              free;
    logic                              free_cta;
    logic [Slices-1:0][Slots-1:0]      raise;
    logic [Slices-1:0][Slots-1:0][2:0] raise_set;
    logic [Slices-1:0][Slots-1:0]      flush;
    logic                              lsu_ready;
  } choice_t;

  choice_t choice;
  assign choice = choice_t'(choice_i[$bits(choice_t)-1:0]);

  function automatic smask_t set_of(gang_e width, logic [1:0] slice);
    case (width)
      GangFour: return 4'b1111;
      GangTwo:  return slice[1] ? 4'b1100 : 4'b0011;
      default:  return smask_t'(1) << slice;
    endcase
  endfunction

  function automatic warp_t warp_of(int unsigned slice, int unsigned slot);
    return warp_id(slice_t'(slice), slot_t'(slot));
  endfunction

  // Unit under test
  warp_init_t                 warp_init;
  kill_t                      kill;
  cta_vec_t                   cta_dead;
  ord_req_t   [MaxSlices-1:0] ord_req;
  ord_gnt_t                   ord_gnt;
  warp_vec_t                  warp_live;
  warp_vec_t                  joined;
  warp_vec_t                  hold;
  gang_e      [ MaxWarps-1:0] width;

  gsc_gang #(
      .Cfg(Cfg)
  ) u_gang (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .warp_init_i  (warp_init),
      .kill_i       (kill),
      .cta_dead_i   (cta_dead),
      .ord_req_i    (ord_req),
      .lsu_ready_i  (choice.lsu_ready),
      .event_credit_i('0),
      .ord_gnt_o    (ord_gnt),
      .ord_i        ('0),
      .err_o        (),
      .kill_req_o   (),
      .warp_live_i  (warp_live),
      .br_res_i     ('0),
      .gang_joined_o(joined),
      .gang_hold_o  (hold),
      .gang_width_o (width)
  );

  // Placement state per warp slot. As in the CTA unit, a gang or lone warp
  // takes its slot in every slice of its set at once, its members are
  // initialized one at a time with gaps, and slots are freed per CTA once
  // none of its warps is live. Two CTA numbers take turns.
  logic   [Slices-1:0][Slots-1:0] alloc_q;
  logic   [Slices-1:0][Slots-1:0] cta_q;
  gang_e  [Slices-1:0][Slots-1:0] width_q;
  smask_t [Slices-1:0][Slots-1:0] set_q;
  logic   [Slices-1:0][Slots-1:0] inited_q;
  logic   [Slices-1:0][Slots-1:0] live_q;
  logic   [Slices-1:0][Slots-1:0] ended_q;
  logic   [       1:0]            dead_q;
  logic   [Slices-1:0][Slots-1:0] complete;
  logic   [Slices-1:0][Slots-1:0] ready_q;
  smask_t [Slices-1:0][Slots-1:0] group_q;

  // Initialization in progress
  smask_t                         todo_q;
  logic                           todo_slot_q;
  gang_e                          todo_width_q;
  smask_t                         todo_set_q;
  logic                           todo_cta_q;

  gang_e                          start_width;
  smask_t                         start_set;
  logic                           start_ok;
  logic                           send_ok;
  logic   [       1:0]            send_slice;
  logic                           kill_valid;
  logic                           kill_placed;
  logic                           free_ok;

  always_comb begin
    start_width = (choice.start_width == 2'd1) ? GangTwo :
                  (choice.start_width == 2'd2) ? GangFour : GangOne;
    start_set = set_of(start_width, choice.start_slice);
    // Only a placed CTA is killed. FV_INIT_APART keeps a member's
    // initialization out of its own CTA's kill cycle.
    kill_valid = (choice.kill == 3'b111);
    kill_placed = 1'b0;
    for (int slice = 0; slice < Slices; slice++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (alloc_q[slice][slot] && cta_q[slice][slot] == choice.kill_cta) kill_placed = 1'b1;
      end
    end
    kill_valid = kill_valid && kill_placed;
`ifdef FV_INIT_APART
    if (choice.send && todo_q != '0 && todo_cta_q == choice.kill_cta) kill_valid = 1'b0;
`endif
    start_ok = choice.start && !kill_valid && todo_q == '0 && !dead_q[choice.start_cta];
    for (int slice = 0; slice < Slices; slice++) begin
      if (start_set[slice] && alloc_q[slice][choice.start_slot]) start_ok = 1'b0;
    end

    // The chosen member if it is still due, else the lowest one
    send_slice = choice.send_slice;
    if (!todo_q[send_slice]) begin
      for (int slice = Slices - 1; slice >= 0; slice--) begin
        if (todo_q[slice]) send_slice = 2'(slice);
      end
    end
    send_ok = choice.send && todo_q != '0;

    free_ok = choice.free && !choice.start && !kill_valid &&
        !(todo_q != '0 && todo_cta_q == choice.free_cta);
    for (int slice = 0; slice < Slices; slice++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (alloc_q[slice][slot] && cta_q[slice][slot] == choice.free_cta &&
            (live_q[slice][slot] || ready_q[slice][slot] ||
             (inited_q[slice][slot] && !ended_q[slice][slot] && !dead_q[choice.free_cta])))
        begin
          free_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    warp_init = '0;
    if (send_ok) begin
      warp_init.valid = 1'b1;
      warp_init.warp = warp_id(send_slice, slot_t'(todo_slot_q));
      warp_init.cta = cta_t'(todo_cta_q);
      warp_init.gang = todo_width_q;
      warp_init.members = todo_set_q;
    end
    kill.valid = kill_valid;
    kill.cta   = cta_t'(choice.kill_cta);
    cta_dead   = cta_vec_t'(dead_q);
    warp_live  = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      for (int slot = 0; slot < Slots; slot++)
      warp_live[warp_of(slice, slot)] = live_q[slice][slot];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q      <= '0;
      cta_q        <= '0;
      width_q      <= {Slices * Slots{GangOne}};
      set_q        <= '0;
      inited_q     <= '0;
      live_q       <= '0;
      ended_q      <= '0;
      dead_q       <= '0;
      todo_q       <= '0;
      todo_slot_q  <= '0;
      todo_width_q <= GangOne;
      todo_set_q   <= '0;
      todo_cta_q   <= '0;
    end else begin
      // Liveness trails the initialization, and a warp ends once
      for (int slice = 0; slice < Slices; slice++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (inited_q[slice][slot] && !ended_q[slice][slot] && !live_q[slice][slot] &&
              choice.live_rise[slice][slot]) begin
            live_q[slice][slot] <= 1'b1;
          end
          if (live_q[slice][slot] && choice.live_fall[slice][slot] && complete[slice][slot]) begin
            live_q[slice][slot]  <= 1'b0;
            ended_q[slice][slot] <= 1'b1;
          end
        end
      end

      if (send_ok) begin
        todo_q[send_slice] <= 1'b0;
        inited_q[send_slice][todo_slot_q] <= 1'b1;
      end

      if (start_ok) begin
        todo_q       <= start_set;
        todo_slot_q  <= choice.start_slot;
        todo_width_q <= start_width;
        todo_set_q   <= start_set;
        todo_cta_q   <= choice.start_cta;
        for (int slice = 0; slice < Slices; slice++) begin
          if (start_set[slice]) begin
            alloc_q[slice][choice.start_slot]  <= 1'b1;
            cta_q[slice][choice.start_slot]    <= choice.start_cta;
            width_q[slice][choice.start_slot]  <= start_width;
            set_q[slice][choice.start_slot]    <= start_set;
            inited_q[slice][choice.start_slot] <= 1'b0;
            live_q[slice][choice.start_slot]   <= 1'b0;
            ended_q[slice][choice.start_slot]  <= 1'b0;
          end
        end
      end

      // A kill ends every warp of the CTA and stops its initialization
      if (kill_valid) begin
        dead_q[choice.kill_cta] <= 1'b1;
        if (todo_cta_q == choice.kill_cta) todo_q <= '0;
        for (int slice = 0; slice < Slices; slice++) begin
          for (int slot = 0; slot < Slots; slot++) begin
            if (alloc_q[slice][slot] && cta_q[slice][slot] == choice.kill_cta) begin
              live_q[slice][slot]  <= 1'b0;
              ended_q[slice][slot] <= 1'b1;
            end
          end
        end
      end

      if (free_ok) begin
        dead_q[choice.free_cta] <= 1'b0;
        for (int slice = 0; slice < Slices; slice++) begin
          for (int slot = 0; slot < Slots; slot++) begin
            if (alloc_q[slice][slot] && cta_q[slice][slot] == choice.free_cta) begin
              alloc_q[slice][slot] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Ordered-path requests. A collector drops its request at the end of the
  // cycle in which it sees the grant, and a dead CTA's requests may linger.
  logic [Slices-1:0][Slots-1:0] seen;

  always_comb begin
    ord_req = '0;
    seen = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        ord_req[slice].ready[slot] = ready_q[slice][slot];
        ord_req[slice].lsu[slot] = ready_q[slice][slot];
        ord_req[slice].group[slot] = group_q[slice][slot];
        seen[slice][slot] = ord_gnt.valid && ord_gnt.slot == slot_t'(slot) && ord_gnt.group[slice];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      group_q <= '0;
    end else begin
      for (int slice = 0; slice < Slices; slice++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (seen[slice][slot] || (dead_q[cta_q[slice][slot]] && choice.flush[slice][slot])) begin
            ready_q[slice][slot] <= 1'b0;
          end else if (!ready_q[slice][slot] && choice.raise[slice][slot] &&
                       live_q[slice][slot] && choice.raise_set[slice][slot] < 3'(NumSets) &&
                       SliceSets[choice.raise_set[slice][slot]][slice]) begin
            ready_q[slice][slot] <= 1'b1;
            group_q[slice][slot] <= SliceSets[choice.raise_set[slice][slot]];
          end
        end
      end
    end
  end

  // Groups every member of which requests, not yet served and not dead
  logic [Slots-1:0][NumSets-1:0] want;
  logic [Slots-1:0][NumSets-1:0] live_want;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int set = 0; set < NumSets; set++) begin
        want[slot][set] = 1'b1;
        live_want[slot][set] = 1'b1;
        for (int slice = 0; slice < Slices; slice++) begin
          if (SliceSets[set][slice]) begin
            if (!ready_q[slice][slot] || group_q[slice][slot] != SliceSets[set] ||
                seen[slice][slot]) begin
              want[slot][set] = 1'b0;
            end
            if (dead_q[cta_q[slice][slot]]) live_want[slot][set] = 1'b0;
          end
        end
        live_want[slot][set] = live_want[slot][set] && want[slot][set];
      end
    end
  end

  // Expected grants, registered a cycle ahead of the unit's grant
  logic [Slots-1:0][NumSets-1:0] allowed_q;
  logic [Slots-1:0][NumSets-1:0] asked_q;
  logic [Slots-1:0][NumSets-1:0] pressed_q;
  logic [Slots-1:0][NumSets-1:0][WaitBits-1:0] wait_q;
  logic [Slots-1:0][NumSets-1:0] granted;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      for (int set = 0; set < NumSets; set++) begin
        granted[slot][set] = ord_gnt.valid && ord_gnt.slot == slot_t'(slot) &&
            ord_gnt.group == SliceSets[set];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      allowed_q <= '0;
      asked_q   <= '0;
      pressed_q <= '0;
      wait_q    <= '0;
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        for (int set = 0; set < NumSets; set++) begin
          allowed_q[slot][set] <= live_want[slot][set] && choice.lsu_ready;
          asked_q[slot][set]   <= live_want[slot][set];
          pressed_q[slot][set] <= live_want[slot][set] && choice.lsu_ready;
          if (granted[slot][set] || !asked_q[slot][set]) wait_q[slot][set] <= '0;
          else if (pressed_q[slot][set] && wait_q[slot][set] != '1) begin
            wait_q[slot][set] <= wait_q[slot][set] + 1'b1;
          end
        end
      end
    end
  end

  // Gang view per warp, from the placement model
  logic [Slices-1:0][Slots-1:0] stay_q;

  always_comb begin
    for (int slice = 0; slice < Slices; slice++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        complete[slice][slot] = alloc_q[slice][slot];
        for (int member = 0; member < Slices; member++) begin
          if (set_q[slice][slot][member] &&
              (!inited_q[member][slot] || cta_q[member][slot] != cta_q[slice][slot])) begin
            complete[slice][slot] = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stay_q <= '0;
    end else begin
      for (int slice = 0; slice < Slices; slice++) begin
        for (int slot = 0; slot < Slots; slot++) begin
          stay_q[slice][slot] <= joined[warp_of(slice, slot)] && live_q[slice][slot] &&
              !(kill_valid && choice.kill_cta == cta_q[slice][slot]);
        end
      end
    end
  end

`ifdef FORMAL
  // Reset in the first cycle only
  logic init_q = 1'b0;
  always_ff @(posedge clk) init_q <= 1'b1;
  assume property (@(posedge clk) rst_ni == init_q);
`endif

  // Properties, each as one expression for the proof. A proof task may skip
  // the table or the arbiter group.
`ifndef FV_SKIP_TABLE
  for (genvar slice = 0; slice < Slices; slice++) begin : g_warp
    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
      localparam warp_t Warp = warp_id(slice_t'(slice), slot_t'(slot));

      // Joined only with every member initialized, at the placed width
      assert property (@(posedge clk) !rst_ni || !joined[Warp] ||
                       (complete[slice][slot] && width_q[slice][slot] != GangOne));
      assert property (@(posedge clk) !rst_ni || !joined[Warp] ||
                       width[Warp] == width_q[slice][slot]);

      // Fetch held while a member is missing
      assert property (@(posedge clk) !rst_ni || !inited_q[slice][slot] ||
                       ended_q[slice][slot] || width_q[slice][slot] == GangOne ||
                       complete[slice][slot] || hold[Warp]);
      assert property (@(posedge clk) !rst_ni || !(hold[Warp] && joined[Warp]));

      // A member leaves only once its threads have ended
      assert property (@(posedge clk) !rst_ni || !stay_q[slice][slot] || joined[Warp]);
    end
  end

`endif

`ifndef FV_SKIP_ARB
  for (genvar slot = 0; slot < Slots; slot++) begin : g_group
    for (genvar set = 0; set < NumSets; set++) begin : g_set
      // Only a requesting, live group, and each within the bound
      assert property (@(posedge clk) !rst_ni || !granted[slot][set] || allowed_q[slot][set]);
      assert property (@(posedge clk) !rst_ni || wait_q[slot][set] <= WaitBits'(RoundBound));
    end
  end

  assert property (@(posedge clk) !rst_ni || !ord_gnt.valid ||
                   (ord_gnt.slot < slot_t'(Slots) && granted[ord_gnt.slot[0]] != '0));
`endif

`ifndef FORMAL
  // The same properties as sequences, for the simulator
  for (genvar slice = 0; slice < Slices; slice++) begin : g_seq_warp
    for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
      localparam warp_t Warp = warp_id(slice_t'(slice), slot_t'(slot));

      assert property (@(posedge clk) disable iff (!rst_ni)
                       joined[Warp] |-> complete[slice][slot] &&
                       width[Warp] == width_q[slice][slot] && width_q[slice][slot] != GangOne)
      else $error("warp %0d: joined before every member was initialized", Warp);

      assert property (@(posedge clk) disable iff (!rst_ni)
                       inited_q[slice][slot] && !ended_q[slice][slot] &&
                       width_q[slice][slot] != GangOne && !complete[slice][slot] |->
                       hold[Warp] && !joined[Warp])
      else $error("warp %0d: fetch not held while a member is missing", Warp);

      assert property (@(posedge clk) disable iff (!rst_ni) joined[Warp] |-> !hold[Warp])
      else $error("warp %0d: held and joined at once", Warp);

      assert property (@(posedge clk) disable iff (!rst_ni)
                       joined[Warp] && live_q[slice][slot] &&
                       !(kill_valid && choice.kill_cta == cta_q[slice][slot]) |=> joined[Warp])
      else $error("warp %0d: left its gang while live", Warp);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni)
                   ord_gnt.valid |-> ord_gnt.slot < slot_t'(Slots) && granted[ord_gnt.slot[0]] != '0)
  else $error("grant to a slot or slice set that does not exist");

  for (genvar slot = 0; slot < Slots; slot++) begin : g_seq_group
    for (genvar set = 0; set < NumSets; set++) begin : g_set
      assert property (@(posedge clk) disable iff (!rst_ni)
                       !(live_want[slot][set] && choice.lsu_ready) |=> !granted[slot][set])
      else $error("slot %0d set %0d: granted without a live request", slot, set);

      assert property (@(posedge clk) disable iff (!rst_ni)
                       (live_want[slot][set] && choice.lsu_ready) [* RoundBound + 1] |=>
                       !(live_want[slot][set] && choice.lsu_ready))
      else $error("slot %0d set %0d: not granted within the bound", slot, set);
    end
  end
`endif

endmodule
