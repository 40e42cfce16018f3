// Decode stage: instruction buffer, scoreboard and gang issue arbitration.
// Fetched pairs are decoded into two buffer entries per narrow warp, and a
// joined gang's pair sits in its leader's entries. Each cycle we work out
// which buffer heads are free of register and memory hazards, hand the
// joined gangs' heads to the member slice schedulers first, and let each
// slice scheduler pick among its lone warps for the slices left over.
module gsc_decode #(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset as their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  gsc_pkg::fetch_pkt_t fetch_i,
    input  gsc_pkg::fetch_pkt_t fetch_odd_i,
    output gsc_pkg::warp_vec_t  ibuf_empty_o,
    output gsc_pkg::fetch_adv_t adv_o,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the warp, its CTA and the load-split policy matter here
    input gsc_pkg::warp_init_t warp_init_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input gsc_pkg::kill_t      kill_i,
    input gsc_pkg::cta_vec_t   cta_dead_i,
    input gsc_pkg::kill_t      cta_freed_i,

    input gsc_pkg::sb_clear_t [gsc_pkg::MaxSlices-1:0][gsc_pkg::NumBanks-1:0] sb_clear_i,
    input gsc_pkg::coll_src_t [gsc_pkg::MaxSlices-1:0][7:0] coll_src_i,
    input gsc_pkg::warp_vec_t mem_pass_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The record stays with gsc_cta and RAS
    input gsc_pkg::fault_t lsu_fault_i,
    // The grant's credit flag is for the divergence unit
    input gsc_pkg::ord_gnt_t ord_gnt_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output gsc_pkg::fault_t    fault_o,
    output gsc_pkg::warp_vec_t warp_busy_o,

    // Slice schedulers
    output logic            [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] sched_ready_o,
    output logic            [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] sched_gang_ready_o,
    output gsc_pkg::issue_t [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] sched_head_o,
    output gsc_pkg::cta_t   [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] sched_head_cta_o,
    output gsc_pkg::issue_t [gsc_pkg::MaxSlices-1:0]                        sched_gang_o,
    output logic            [gsc_pkg::MaxSlices-1:0]                        sched_go_o,
    output logic            [gsc_pkg::MaxSlices-1:0]                        sched_init_valid_o,
    output gsc_pkg::slot_t                                                  sched_init_slot_o,
    output logic            [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] sched_kill_slots_o,
    input  logic            [gsc_pkg::MaxSlices-1:0]                        sched_pick_valid_i,
    input  gsc_pkg::slot_t  [gsc_pkg::MaxSlices-1:0]                        sched_pick_slot_i,
    input  logic            [gsc_pkg::MaxSlices-1:0]                        sched_can_take_i,
    input  logic            [gsc_pkg::MaxSlices-1:0]                        sched_coll_free_i,
    input  gsc_pkg::issue_t [gsc_pkg::MaxSlices-1:0]                        sched_stage_i,
    input  logic            [gsc_pkg::MaxSlices-1:0]                        sched_starve_i,
    input  logic            [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] sched_gang_starve_i,
    input  logic            [gsc_pkg::MaxSlices-1:0]                        sched_ord_full_next_i,
    output logic            [gsc_pkg::MaxSlices-1:0]                        sched_ord_claim_o,
    output logic            [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] sched_gang_held_o,
    output logic            [gsc_pkg::MaxSlices-1:0]                        sched_gang_held_here_o,
    output logic            [gsc_pkg::MaxSlices-1:0]                        sched_gang_held_other_o
);

  import gsc_pkg::*;

  localparam int unsigned Slices = Cfg.num_slices;
  localparam int unsigned Slots = Cfg.warps_per_slice;
  localparam int unsigned Collectors = 8;
  localparam pc_t InstrBytes = pc_t'(8);

  typedef logic [NumRegs-1:0] reg_vec_t;
  typedef logic [MaxSlots-1:0] slot_vec_t;

  // Decoded write of one fetched pair
  typedef struct packed {
    logic  valid;
    warp_t warp;
    logic  write0;
    logic  write1;
    logic  fault;
    dec_t  dec0;
    dec_t  dec1;
    pc_t   pc;
    pc_t   next_pc;
    logic  ctrl;
    logic  park;
  } pair_write_t;

  // Per-warp state
  logic [1:0] ent_valid_q[MaxWarps];
  logic [1:0] ent_fault_q[MaxWarps];
  dec_t ent_dec_q[MaxWarps][2];
  pc_t pc_q[MaxWarps];
  split_t split_q[MaxWarps];
  gmask_t mask_q[MaxWarps];
  gang_e width_q[MaxWarps];
  logic [1:0] resp_q[MaxWarps];
  cta_t cta_q[MaxWarps];
  reg_vec_t sb_q[MaxWarps];
  warp_vec_t live_q;
  warp_vec_t halted_q;
  warp_vec_t memwait_q;
  warp_vec_t ordwait_q;
  warp_vec_t advq_q;
  warp_vec_t advpend_q;
  pc_t adv_pc_q[MaxWarps];
  logic adv_ctrl_q[MaxWarps];
  logic adv_park_q[MaxWarps];
  warp_vec_t lsplit_en_q;
  warp_vec_t leader_q;
  warp_vec_t mem_wr_q;
  reg_t mem_rd_q[MaxWarps];

  logic [1:0] ent_valid_d[MaxWarps];
  logic [1:0] ent_fault_d[MaxWarps];
  dec_t ent_dec_d[MaxWarps][2];
  pc_t pc_d[MaxWarps];
  split_t split_d[MaxWarps];
  gmask_t mask_d[MaxWarps];
  gang_e width_d[MaxWarps];
  logic [1:0] resp_d[MaxWarps];
  cta_t cta_d[MaxWarps];
  reg_vec_t sb_d[MaxWarps];
  warp_vec_t live_d;
  warp_vec_t halted_d;
  warp_vec_t memwait_d;
  warp_vec_t ordwait_d;
  warp_vec_t advq_d;
  warp_vec_t advpend_d;
  pc_t adv_pc_d[MaxWarps];
  logic adv_ctrl_d[MaxWarps];
  logic adv_park_d[MaxWarps];
  warp_vec_t lsplit_en_d;
  warp_vec_t leader_d;
  warp_vec_t mem_wr_d;
  reg_t mem_rd_d[MaxWarps];

  warp_vec_t warp_used;

  // Warps of a CTA that is being killed or is dead. An init can land in the
  // kill cycle, so the dead bit is checked in every cycle, not only at the kill.
  // The dead bit is looked up a cycle ahead at each warp's next CTA and
  // registered, which keeps the CTA index off the issue path. A CTA that dies
  // in the next cycle is still caught, because its dead bit rises with kill_i.
  // A dead bit only falls when the CTA slot is placed again, and no live warp
  // names that slot then, so the late fall changes nothing.
  warp_vec_t killing;
  warp_vec_t dead_q;

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      killing[w] = (kill_i.valid && cta_q[w] == kill_i.cta) || dead_q[w];
    end
  end

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      warp_used[w] = ((w / MaxSlots) < Slices) && ((w % MaxSlots) < Slots);
    end
  end

  // ---------------------------------------------------------------------------
  // Fetched pairs
  // ---------------------------------------------------------------------------

  fetch_pkt_t  packet    [2];
  pair_write_t pair_write[2];

  assign packet[0] = fetch_i;
  assign packet[1] = fetch_odd_i;

  function automatic logic is_ctrl(op_e op);
    return op == OpBra || op == OpBar || op == OpExit;
  endfunction

  // A load-split member parks for the re-join in front of anything that can
  // fault or pass data between members, so it runs INT, FMA and SFU work only
  function automatic logic is_rejoin(pipe_e pipe, logic invalid);
    return is_ordered(pipe) || invalid;
  endfunction

  // A load is checked for a split only when two members or more have lanes in it
  function automatic logic shared_load(gmask_t mask);
    int unsigned members;
    members = 0;
    for (int m = 0; m < MaxSlices; m++) members += int'(mask[Lanes*m+:Lanes] != '0);
    return members >= 2;
  endfunction

  for (genvar lane = 0; lane < 2; lane++) begin : g_pair
    dec_t dec0;
    dec_t dec1;
    pc_t  pc1;
    logic stop0;
    logic stop1;
    logic check0;
    logic check1;

    gsc_decode_instr u_dec0 (
        .instr_i(packet[lane].instr[0]),
        .dec_o  (dec0)
    );

    gsc_decode_instr u_dec1 (
        .instr_i(packet[lane].instr[1]),
        .dec_o  (dec1)
    );

    assign pc1   = packet[lane].pc + InstrBytes;
    assign stop0 = packet[lane].stop_valid && packet[lane].pc == packet[lane].stop_pc;
    assign stop1 = packet[lane].stop_valid && pc1 == packet[lane].stop_pc;

    // A ganged global load is checked for a load split, so the pair ends after it
    assign check0 = packet[lane].width != GangOne && lsplit_en_q[packet[lane].warp] &&
        shared_load(packet[lane].mask) && dec0.op == OpLdg;
    assign check1 = packet[lane].width != GangOne && lsplit_en_q[packet[lane].warp] &&
        shared_load(packet[lane].mask) && dec1.op == OpLdg;

    always_comb begin
      pair_write[lane] = '0;
      pair_write[lane].valid = packet[lane].valid && live_q[packet[lane].warp] &&
          (!halted_q[packet[lane].warp] || packet[lane].width != GangOne);
      pair_write[lane].warp = packet[lane].warp;
      pair_write[lane].dec0 = dec0;
      pair_write[lane].dec1 = dec1;
      pair_write[lane].dec0.lsplit = check0;
      pair_write[lane].dec1.lsplit = check1;
      pair_write[lane].pc = packet[lane].pc;

      if (packet[lane].lsplit && (packet[lane].fault || is_rejoin(dec0.pipe, dec0.invalid))) begin
        pair_write[lane].next_pc = packet[lane].pc;
        pair_write[lane].park = 1'b1;
      end else if (packet[lane].fault) begin
        // The faulted entry waits at the head for its record, and fetch waits too
        pair_write[lane].write0 = 1'b1;
        pair_write[lane].fault = 1'b1;
        pair_write[lane].next_pc = packet[lane].pc;
        pair_write[lane].ctrl = 1'b1;
      end else if (stop0) begin
        pair_write[lane].next_pc = packet[lane].stop_pc;
      end else begin
        pair_write[lane].write0  = 1'b1;
        pair_write[lane].next_pc = pc1;
        if (is_ctrl(dec0.op) || dec0.invalid || check0) begin
          pair_write[lane].ctrl = 1'b1;
        end else if (packet[lane].count == 2'd2 && !stop1) begin
          if (packet[lane].lsplit && is_rejoin(dec1.pipe, dec1.invalid)) begin
            pair_write[lane].park = 1'b1;
          end else begin
            pair_write[lane].write1 = 1'b1;
            pair_write[lane].next_pc = pc1 + InstrBytes;
            pair_write[lane].ctrl = is_ctrl(dec1.op) || dec1.invalid || check1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Buffer heads and hazards
  // ---------------------------------------------------------------------------

  warp_vec_t head_valid;
  warp_vec_t head_fault;
  logic head_index[MaxWarps];
  dec_t head_dec[MaxWarps];
  warp_vec_t hazard_free;

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      head_index[w] = !ent_valid_q[w][0];
      head_valid[w] = (ent_valid_q[w] != 2'b00) && warp_used[w];
      head_dec[w]   = ent_dec_q[w][head_index[w]];
      head_fault[w] = ent_fault_q[w][head_index[w]] || head_dec[w].invalid;
    end
  end

  // A gang member checks its own registers against its leader's head
  /* verilator lint_off UNUSEDSIGNAL */
  // Hazards look at the register fields only
  function automatic logic is_ordered(pipe_e pipe);
    return pipe == PipeMem || pipe == PipeCtrl;
  endfunction

  dec_t effective[MaxWarps];
  /* verilator lint_on UNUSEDSIGNAL */

  // A halted member of a joined gang counts as free, like one whose threads
  // have exited, and its slice issues the gang's instructions with no lanes
  warp_vec_t gang_free;

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      int slice;
      int slot;
      warp_t lead4;
      warp_t lead2;
      logic raw;
      logic war;
      slice = w / MaxSlots;
      slot = w % MaxSlots;
      lead4 = warp_t'(slot);
      lead2 = warp_t'((slice & 2) * MaxSlots + slot);

      effective[w] = head_dec[w];
      if (slice > 0 && head_valid[lead4] && width_q[lead4] == GangFour) begin
        effective[w] = head_dec[lead4];
      end else if ((slice % 2) == 1 && head_valid[lead2] && width_q[lead2] == GangTwo) begin
        effective[w] = head_dec[lead2];
      end

      raw = (effective[w].use_ra && sb_q[w][effective[w].ra]) ||
          (effective[w].use_rb && sb_q[w][effective[w].rb]) ||
          (effective[w].use_rc && sb_q[w][effective[w].rc]) ||
          (effective[w].wr_rd && sb_q[w][effective[w].rd]);

      war = 1'b0;
      if (effective[w].wr_rd) begin
        for (int c = 0; c < Collectors; c++) begin
          if (coll_src_i[slice][c].busy && coll_src_i[slice][c].slot == slot_t'(slot)) begin
            for (int k = 0; k < 3; k++) begin
              if (coll_src_i[slice][c].pending[k] &&
                  coll_src_i[slice][c].src[k] == effective[w].rd) begin
                war = 1'b1;
              end
            end
          end
        end
        if (sched_stage_i[slice].valid && sched_stage_i[slice].slot == slot_t'(slot)) begin
          if ((sched_stage_i[slice].dec.use_ra && sched_stage_i[slice].dec.ra == effective[w].rd) ||
              (sched_stage_i[slice].dec.use_rb && sched_stage_i[slice].dec.rb == effective[w].rd) ||
              (sched_stage_i[slice].dec.use_rc && sched_stage_i[slice].dec.rc == effective[w].rd))
          begin
            war = 1'b1;
          end
        end
      end

      // One ordered instruction per warp in the collectors, because another
      // split of the warp may reach a branch or memory access meanwhile
      gang_free[w] = warp_used[w] && live_q[w] && !memwait_q[w] && !raw && !war &&
          !(ordwait_q[w] && is_ordered(effective[w].pipe)) && !killing[w];
      hazard_free[w] = gang_free[w] && !halted_q[w];
    end
  end

  // ---------------------------------------------------------------------------
  // Ready heads
  // ---------------------------------------------------------------------------

  // Readiness is registered to cut the path from the scoreboard to the
  // issue stage. A warp picked in the previous cycle has a new head that the
  // registered copy has not seen yet, so it sits out one cycle. Every other
  // change to a head or its hazards only makes the copy too cautious.
  warp_vec_t lone_next;
  slot_vec_t four_next;
  slot_vec_t [1:0] pair_next;
  warp_vec_t lone_ready_q;
  slot_vec_t four_ready_q;
  slot_vec_t [1:0] pair_ready_q;
  warp_vec_t picked;
  warp_vec_t picked_q;
  warp_vec_t lone_ready;
  slot_vec_t four_ready;
  slot_vec_t [1:0] pair_ready;

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      lone_next[w] = head_valid[w] && !head_fault[w] && width_q[w] == GangOne && hazard_free[w];
    end

    for (int t = 0; t < MaxSlots; t++) begin
      four_next[t] = (Slices >= 4) && head_valid[t] && !head_fault[t] &&
          width_q[t] == GangFour && gang_free[t] && gang_free[MaxSlots+t] &&
          gang_free[2*MaxSlots+t] && gang_free[3*MaxSlots+t];
      for (int p = 0; p < 2; p++) begin
        pair_next[p][t] = (Slices >= 2 * p + 2) && head_valid[2*p*MaxSlots+t] &&
            !head_fault[2*p*MaxSlots+t] && width_q[2*p*MaxSlots+t] == GangTwo &&
            gang_free[2*p*MaxSlots+t] && gang_free[(2*p+1)*MaxSlots+t];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lone_ready_q <= '0;
      four_ready_q <= '0;
      pair_ready_q <= '0;
      picked_q <= '0;
    end else begin
      lone_ready_q <= lone_next;
      four_ready_q <= four_next;
      pair_ready_q <= pair_next;
      picked_q <= picked;
    end
  end

  // The registered copy predates a kill or a halt that dropped the entries,
  // so warps of the CTA being killed and empty buffers are masked here as
  // well. Members of a gang share the leader's CTA.
  always_comb begin
    lone_ready = lone_ready_q & ~picked_q & ~killing & head_valid;
    for (int t = 0; t < MaxSlots; t++) begin
      four_ready[t] = four_ready_q[t] && head_valid[t] && !killing[t] && !picked_q[t] &&
          !picked_q[MaxSlots+t] && !picked_q[2*MaxSlots+t] && !picked_q[3*MaxSlots+t];
      for (int p = 0; p < 2; p++) begin
        pair_ready[p][t] = pair_ready_q[p][t] && head_valid[2*p*MaxSlots+t] &&
            !killing[2*p*MaxSlots+t] && !picked_q[2*p*MaxSlots+t] &&
            !picked_q[(2*p+1)*MaxSlots+t];
      end
    end
  end

  always_comb begin
    sched_ready_o = lone_ready;
    sched_gang_ready_o = '0;
    sched_gang_ready_o[0] = four_ready | pair_ready[0];
    sched_gang_ready_o[2] = pair_ready[1];
    for (int w = 0; w < MaxWarps; w++) begin
      sched_head_cta_o[w/MaxSlots][w%MaxSlots] = cta_q[w];
      sched_head_o[w/MaxSlots][w%MaxSlots] = '{
          valid: head_valid[w],
          slot: slot_t'(w % MaxSlots),
          split: split_q[w],
          pc: pc_q[w],
          mask: mask_q[w][Lanes-1:0],
          dec: head_dec[w],
          group: smask_t'(1 << (w / MaxSlots))
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Gang arbitration
  // ---------------------------------------------------------------------------

  logic  [MaxSlices-1:0] gang_load;
  slot_t [MaxSlices-1:0] gang_slot;
  warp_t [MaxSlices-1:0] gang_leader;

  // A ganged ordered-path head waits while any member slice has its ordered
  // share full. Once it has starved it claims the share in every member
  // slice, which then holds its own lone ordered heads until the gang is in.
  slot_vec_t four_held;
  slot_vec_t [1:0] pair_held;
  slot_vec_t four_held_next;
  slot_vec_t [1:0] pair_held_next;
  slot_vec_t four_open;
  slot_vec_t [1:0] pair_open;

  // The hold is registered from this cycle's head and the schedulers' limit
  // of the next cycle, which keeps the limit and the head decode off the gang
  // pick. A head that changes meanwhile belongs to a gang that is not ready
  // in the next cycle (picked, emptied or killed), so the late head is never
  // seen and the hold is that of the same cycle.
  warp_vec_t lsu_head;

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) lsu_head[w] = lsu_path(head_dec[w].pipe, head_dec[w].op);
    for (int t = 0; t < MaxSlots; t++) begin
      four_held_next[t] = lsu_head[t] && (sched_ord_full_next_i != '0);
      for (int p = 0; p < 2; p++) begin
        pair_held_next[p][t] = lsu_head[2*p*MaxSlots+t] && (sched_ord_full_next_i[2*p+:2] != 2'b00);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      four_held <= '0;
      pair_held <= '0;
    end else begin
      four_held <= four_held_next;
      pair_held <= pair_held_next;
    end
  end

  always_comb begin
    sched_ord_claim_o = '0;
    for (int t = 0; t < MaxSlots; t++) begin
      if (four_ready[t] && four_held[t] && sched_gang_starve_i[0][t]) sched_ord_claim_o = '1;
      for (int p = 0; p < 2; p++) begin
        if (pair_ready[p][t] && pair_held[p][t] && sched_gang_starve_i[2*p][t]) begin
          sched_ord_claim_o[2*p+:2] = 2'b11;
        end
      end
    end
    four_open = four_ready & ~four_held;
    for (int p = 0; p < 2; p++) pair_open[p] = pair_ready[p] & ~pair_held[p];
  end

  // Held gang heads for the schedulers' performance events and watchdog
  always_comb begin
    sched_gang_held_o = '0;
    sched_gang_held_here_o = '0;
    sched_gang_held_other_o = '0;
    for (int t = 0; t < MaxSlots; t++) begin
      if (four_ready[t] && four_held[t]) begin
        sched_gang_held_o[0][t] = 1'b1;
        sched_gang_held_here_o = '1;
        if (!load_store(head_dec[t].op)) sched_gang_held_other_o = '1;
      end
      for (int p = 0; p < 2; p++) begin
        if (pair_ready[p][t] && pair_held[p][t]) begin
          sched_gang_held_o[2*p][t] = 1'b1;
          sched_gang_held_here_o[2*p+:2] = 2'b11;
          if (!load_store(head_dec[2*p*MaxSlots+t].op)) sched_gang_held_other_o[2*p+:2] = 2'b11;
        end
      end
    end
  end

  gsc_decode_gang u_gang (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .four_ready_i (four_open),
      .pair_ready_i (pair_open),
      .can_take_i   (sched_can_take_i),
      .starve_i     (sched_starve_i),
      .gang_starve_i(sched_gang_starve_i),
      .load_o       (gang_load),
      .slot_o       (gang_slot),
      .leader_o     (gang_leader)
  );

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      logic [1:0] member;
      member = 2'(s) - gang_leader[s][6:5];
      sched_gang_o[s] = '0;
      if (gang_load[s]) begin
        sched_gang_o[s].valid = 1'b1;
        sched_gang_o[s].slot = gang_slot[s];
        sched_gang_o[s].split = split_q[gang_leader[s]];
        sched_gang_o[s].pc = pc_q[gang_leader[s]];
        sched_gang_o[s].dec = head_dec[gang_leader[s]];
        sched_gang_o[s].mask = halted_q[warp_id(slice_t'(s), gang_slot[s])] ? '0 :
            mask_q[gang_leader[s]][member*Lanes+:Lanes];
        sched_gang_o[s].group = (width_q[gang_leader[s]] == GangFour) ? smask_t'(4'hf) :
            (smask_t'(2'b11) << gang_leader[s][6:5]);
      end
    end
  end

  always_comb begin
    picked = '0;
    for (int s = 0; s < MaxSlices; s++) begin
      if (gang_load[s]) picked[warp_id(slice_t'(s), gang_slot[s])] = 1'b1;
      if (sched_pick_valid_i[s]) picked[warp_id(slice_t'(s), sched_pick_slot_i[s])] = 1'b1;
    end
  end

  // Every member's collector must be free in the same cycle
  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      sched_go_o[s] = ((sched_coll_free_i | ~sched_stage_i[s].group) == '1);
    end
  end

  // Warps with an instruction in an issue stage or a collector
  warp_vec_t stage_holds;
  warp_vec_t collector_holds;

  always_comb begin
    stage_holds = '0;
    collector_holds = '0;
    for (int s = 0; s < MaxSlices; s++) begin
      if (sched_stage_i[s].valid) stage_holds[warp_id(slice_t'(s), sched_stage_i[s].slot)] = 1'b1;
      for (int c = 0; c < Collectors; c++) begin
        if (coll_src_i[s][c].busy) begin
          collector_holds[warp_id(slice_t'(s), coll_src_i[s][c].slot)] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Faults at the buffer head
  // ---------------------------------------------------------------------------

  // A fault waits until the instruction ahead of it has left the issue stage
  // and an earlier memory instruction has passed, which may fault first
  warp_vec_t fault_request;
  warp_vec_t fault_grant;
  warp_t fault_warp;
  smask_t fault_group;

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      fault_request[w] = head_valid[w] && head_fault[w] && live_q[w] &&
          (!halted_q[w] || width_q[w] != GangOne) &&
          !memwait_q[w] && !stage_holds[w];
    end
  end

  gsc_rr_arb #(
      .N(MaxWarps)
  ) u_fault_arb (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .req_i    (fault_request),
      .advance_i(1'b1),
      .gnt_o    (fault_grant),
      /* verilator lint_off PINCONNECTEMPTY */
      .valid_o  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    fault_warp = '0;
    for (int w = 0; w < MaxWarps; w++) begin
      if (fault_grant[w]) fault_warp = warp_t'(w);
    end
    unique case (width_q[fault_warp])
      GangFour: fault_group = 4'hf;
      GangTwo:  fault_group = (smask_t'(2'b11) << fault_warp[6:5]);
      default:  fault_group = smask_t'(1 << fault_warp[6:5]);
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_o <= '0;
    end else begin
      fault_o <= '0;
      if (fault_request != '0) begin
        fault_o.valid <= 1'b1;
        fault_o.slot <= fault_warp[4:0];
        fault_o.group <= fault_group;
        fault_o.cta <= cta_q[fault_warp];
        fault_o.rec.cls <= ent_fault_q[fault_warp][head_index[fault_warp]] ? ErrAxiFill :
            ErrInvalidOp;
        fault_o.rec.warp <= fault_warp;
        fault_o.rec.cta <= cta_q[fault_warp];
        fault_o.rec.resp <= ent_fault_q[fault_warp][head_index[fault_warp]] ?
            resp_q[fault_warp] : 2'b00;
        fault_o.rec.pc <= pc_q[fault_warp];
        fault_o.rec.addr <= pc_q[fault_warp];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Advance events to the divergence unit
  // ---------------------------------------------------------------------------

  warp_vec_t adv_grant;
  warp_t adv_warp;

  gsc_rr_arb #(
      .N(MaxWarps)
  ) u_adv_arb (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .req_i    (advq_q),
      .advance_i(1'b1),
      .gnt_o    (adv_grant),
      /* verilator lint_off PINCONNECTEMPTY */
      .valid_o  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    adv_warp = '0;
    for (int w = 0; w < MaxWarps; w++) begin
      if (adv_grant[w]) adv_warp = warp_t'(w);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      adv_o <= '0;
    end else begin
      adv_o <= '0;
      if (advq_q != '0) begin
        adv_o.valid <= 1'b1;
        adv_o.warp <= adv_warp;
        adv_o.split <= split_q[adv_warp];
        adv_o.next_pc <= adv_pc_q[adv_warp];
        adv_o.ctrl <= adv_ctrl_q[adv_warp];
        adv_o.park <= adv_park_q[adv_warp];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Next state
  // ---------------------------------------------------------------------------

  function automatic logic is_mem_wait(op_e op);
    unique case (op)
      OpLdg, OpStg, OpLds, OpSts, OpShfIdx, OpShfUp, OpShfDn, OpShfXor: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // A leader's entries that hold its gang's pair stay through an LSU fault
  // while another member with lanes in that pair runs on
  logic [MaxSlices-1:0] lsu_keep;

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      warp_t warp;
      int    members;
      warp        = warp_id(slice_t'(s), lsu_fault_i.slot);
      members     = (width_q[warp] == GangFour) ? 4 : (width_q[warp] == GangTwo) ? 2 : 1;
      lsu_keep[s] = 1'b0;
      for (int m = 1; m < MaxSlices; m++) begin
        if (m < members && s + m < MaxSlices && mask_q[warp][Lanes*m+:Lanes] != '0 &&
            !lsu_fault_i.group[s+m] && !halted_q[warp_id(slice_t'(s + m), lsu_fault_i.slot)])
        begin
          lsu_keep[s] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      ent_valid_d[w] = ent_valid_q[w];
      ent_fault_d[w] = ent_fault_q[w];
      ent_dec_d[w] = ent_dec_q[w];
      pc_d[w] = pc_q[w];
      split_d[w] = split_q[w];
      mask_d[w] = mask_q[w];
      width_d[w] = width_q[w];
      resp_d[w] = resp_q[w];
      cta_d[w] = cta_q[w];
      sb_d[w] = sb_q[w];
      adv_pc_d[w] = adv_pc_q[w];
      adv_ctrl_d[w] = adv_ctrl_q[w];
      adv_park_d[w] = adv_park_q[w];
      mem_rd_d[w] = mem_rd_q[w];
    end
    mem_wr_d = mem_wr_q;
    live_d = live_q;
    halted_d = halted_q;
    memwait_d = memwait_q & ~mem_pass_i;
    ordwait_d = ordwait_q;
    if (ord_gnt_i.valid) begin
      for (int s = 0; s < MaxSlices; s++) begin
        if (ord_gnt_i.group[s]) ordwait_d[warp_id(slice_t'(s), ord_gnt_i.slot)] = 1'b0;
      end
    end
    advq_d = advq_q;
    advpend_d = advpend_q;
    lsplit_en_d = lsplit_en_q;
    leader_d = leader_q;

    // Writebacks
    for (int s = 0; s < MaxSlices; s++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (sb_clear_i[s][b].valid) begin
          automatic warp_t warp = warp_id(slice_t'(s), sb_clear_i[s][b].slot);
          sb_d[warp][sb_clear_i[s][b].rd] = 1'b0;
          if (mem_rd_q[warp] == sb_clear_i[s][b].rd) mem_wr_d[warp] = 1'b0;
        end
      end
    end

    // Advance sent
    if (advq_q != '0) advq_d[adv_warp] = 1'b0;
    if (adv_o.valid) advpend_d[adv_o.warp] = 1'b0;

    // Fetched pairs
    for (int lane = 0; lane < 2; lane++) begin
      if (pair_write[lane].valid) begin
        ent_valid_d[pair_write[lane].warp] = {pair_write[lane].write1, pair_write[lane].write0};
        ent_fault_d[pair_write[lane].warp] = {1'b0, pair_write[lane].fault};
        ent_dec_d[pair_write[lane].warp][0] = pair_write[lane].dec0;
        ent_dec_d[pair_write[lane].warp][1] = pair_write[lane].dec1;
        pc_d[pair_write[lane].warp] = pair_write[lane].pc;
        split_d[pair_write[lane].warp] = packet[lane].split;
        mask_d[pair_write[lane].warp] = packet[lane].mask;
        width_d[pair_write[lane].warp] = packet[lane].width;
        resp_d[pair_write[lane].warp] = packet[lane].resp;
        adv_pc_d[pair_write[lane].warp] = pair_write[lane].next_pc;
        adv_ctrl_d[pair_write[lane].warp] = pair_write[lane].ctrl;
        adv_park_d[pair_write[lane].warp] = pair_write[lane].park;
        advq_d[pair_write[lane].warp] = 1'b1;
        advpend_d[pair_write[lane].warp] = 1'b1;
      end
    end

    // Issue: pop the buffer head, mark the destination and the memory wait
    for (int s = 0; s < MaxSlices; s++) begin
      logic  load;
      slot_t slot;
      warp_t owner;
      load  = gang_load[s] || sched_pick_valid_i[s];
      slot  = gang_load[s] ? gang_slot[s] : sched_pick_slot_i[s];
      owner = gang_load[s] ? gang_leader[s] : warp_id(slice_t'(s), slot);
      if (load) begin
        if (owner == warp_id(slice_t'(s), slot)) begin
          if (ent_valid_q[owner][0]) begin
            ent_valid_d[owner][0] = 1'b0;
            pc_d[owner] = pc_q[owner] + InstrBytes;
          end else begin
            ent_valid_d[owner][1] = 1'b0;
          end
        end
        if (head_dec[owner].wr_rd) sb_d[warp_id(slice_t'(s), slot)][head_dec[owner].rd] = 1'b1;
        if (is_mem_wait(head_dec[owner].op)) begin
          memwait_d[warp_id(slice_t'(s), slot)] = 1'b1;
          mem_wr_d[warp_id(slice_t'(s), slot)]  = head_dec[owner].wr_rd;
          mem_rd_d[warp_id(slice_t'(s), slot)]  = head_dec[owner].rd;
        end
        if (is_ordered(head_dec[owner].pipe)) ordwait_d[warp_id(slice_t'(s), slot)] = 1'b1;
      end
    end

    // Faulted head: drop the group's entries and halt its members
    if (fault_request != '0) begin
      ent_valid_d[fault_warp] = 2'b00;
      for (int s = 0; s < MaxSlices; s++) begin
        if (fault_group[s]) halted_d[warp_id(slice_t'(s), fault_warp[4:0])] = 1'b1;
      end
    end

    // Halt on a fault found by the LSU. The faulting memory instruction is the
    // warp's last one, except for an AXI error with precise mode off, and its
    // destination would otherwise stay pending until the slot is placed again.
    if (lsu_fault_i.valid) begin
      for (int s = 0; s < MaxSlices; s++) begin
        automatic warp_t warp = warp_id(slice_t'(s), lsu_fault_i.slot);
        if (lsu_fault_i.group[s] && live_q[warp] && cta_q[warp] == lsu_fault_i.cta) begin
          halted_d[warp] = 1'b1;
          if (!lsu_keep[s]) ent_valid_d[warp] = 2'b00;
          memwait_d[warp] = 1'b0;
          if (mem_wr_q[warp]) sb_d[warp][mem_rd_q[warp]] = 1'b0;
          mem_wr_d[warp] = 1'b0;
        end
      end
    end

    // Kill, and warps initialized into a dead CTA
    for (int w = 0; w < MaxWarps; w++) begin
      if (live_q[w] && killing[w]) begin
        live_d[w] = 1'b0;
        ent_valid_d[w] = 2'b00;
        sb_d[w] = '0;
        memwait_d[w] = 1'b0;
        mem_wr_d[w] = 1'b0;
        ordwait_d[w] = 1'b0;
        advq_d[w] = 1'b0;
        advpend_d[w] = 1'b0;
      end
    end

    // A freed CTA leaves nothing pending, whatever its halted warps still showed
    if (cta_freed_i.valid) begin
      for (int w = 0; w < MaxWarps; w++) begin
        if (cta_q[w] == cta_freed_i.cta) begin
          sb_d[w] = '0;
          memwait_d[w] = 1'b0;
          mem_wr_d[w] = 1'b0;
        end
      end
    end

    // Warp placement
    if (warp_init_i.valid) begin
      live_d[warp_init_i.warp] = 1'b1;
      halted_d[warp_init_i.warp] = 1'b0;
      cta_d[warp_init_i.warp] = warp_init_i.cta;
      lsplit_en_d[warp_init_i.warp] = warp_init_i.policy.loadsplit_en;
      leader_d[warp_init_i.warp] = warp_init_i.gang == GangFour ? warp_init_i.warp[6:5] == 2'd0 :
          warp_init_i.gang == GangTwo && !warp_init_i.warp[5];
      ent_valid_d[warp_init_i.warp] = 2'b00;
      width_d[warp_init_i.warp] = GangOne;
      sb_d[warp_init_i.warp] = '0;
      memwait_d[warp_init_i.warp] = 1'b0;
      mem_wr_d[warp_init_i.warp] = 1'b0;
      ordwait_d[warp_init_i.warp] = 1'b0;
      advq_d[warp_init_i.warp] = 1'b0;
      advpend_d[warp_init_i.warp] = 1'b0;
    end
  end

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      sched_init_valid_o[s] = warp_init_i.valid && warp_init_i.warp[6:5] == slice_t'(s);
      for (int t = 0; t < MaxSlots; t++) begin
        sched_kill_slots_o[s][t] = live_q[s*MaxSlots+t] && killing[s*MaxSlots+t];
      end
    end
  end

  assign sched_init_slot_o = warp_init_i.warp[4:0];

  // Control state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < MaxWarps; w++) begin
        ent_valid_q[w] <= 2'b00;
        width_q[w] <= GangOne;
        cta_q[w] <= '0;
        sb_q[w] <= '0;
      end
      live_q <= '0;
      halted_q <= '0;
      memwait_q <= '0;
      mem_wr_q <= '0;
      ordwait_q <= '0;
      advq_q <= '0;
      advpend_q <= '0;
      lsplit_en_q <= '0;
      leader_q <= '0;
      dead_q <= '0;
    end else begin
      for (int w = 0; w < MaxWarps; w++) begin
        ent_valid_q[w] <= ent_valid_d[w];
        width_q[w] <= width_d[w];
        cta_q[w] <= cta_d[w];
        sb_q[w] <= sb_d[w];
      end
      live_q <= live_d;
      halted_q <= halted_d;
      memwait_q <= memwait_d;
      mem_wr_q <= mem_wr_d;
      ordwait_q <= ordwait_d;
      advq_q <= advq_d;
      advpend_q <= advpend_d;
      lsplit_en_q <= lsplit_en_d;
      leader_q <= leader_d;
      for (int w = 0; w < MaxWarps; w++) dead_q[w] <= cta_dead_i[cta_d[w]];
    end
  end

  // Entry payload, read only while its valid bit is set
  always_ff @(posedge clk) begin
    for (int w = 0; w < MaxWarps; w++) begin
      ent_fault_q[w] <= ent_fault_d[w];
      ent_dec_q[w] <= ent_dec_d[w];
      pc_q[w] <= pc_d[w];
      split_q[w] <= split_d[w];
      mask_q[w] <= mask_d[w];
      resp_q[w] <= resp_d[w];
      adv_pc_q[w] <= adv_pc_d[w];
      adv_ctrl_q[w] <= adv_ctrl_d[w];
      adv_park_q[w] <= adv_park_d[w];
      mem_rd_q[w] <= mem_rd_d[w];
    end
  end

  // Outputs to fetch and dispatch
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ibuf_empty_o <= '0;
      warp_busy_o  <= '0;
    end else begin
      for (int w = 0; w < MaxWarps; w++) begin
        ibuf_empty_o[w] <= (ent_valid_d[w] == 2'b00) && !advpend_d[w] && live_d[w] &&
            (!halted_d[w] || leader_q[w]);
        // A halted warp's scoreboard can hold the destination of a faulted load
        // that no writeback will clear (precise mode off), so it is left out.
        // Its work still in flight shows in the pipes' and the LSU's busy.
        warp_busy_o[w]  <= (sb_d[w] != '0 && !halted_d[w]) || memwait_d[w] || stage_holds[w] ||
            collector_holds[w];
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < 2; lane++) begin : g_pair_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     pair_write[lane].valid |-> ent_valid_q[pair_write[lane].warp] == 2'b00)
    else $error("gsc_decode: fetched pair for a warp whose buffer is not empty");
    assert property (@(posedge clk) disable iff (!rst_ni)
                     pair_write[lane].valid |-> !advpend_q[pair_write[lane].warp])
    else $error("gsc_decode: fetched pair before the previous advance went out");
  end
  assert property (@(posedge clk) disable iff (!rst_ni)
                   fetch_i.valid && fetch_odd_i.valid |-> fetch_i.warp != fetch_odd_i.warp)
  else $error("gsc_decode: both fetch lanes deliver to one warp");
  for (genvar s = 0; s < MaxSlices; s++) begin : g_slice_check
    assert property (@(posedge clk) disable iff (!rst_ni) gang_load[s] |-> !sched_pick_valid_i[s])
    else $error("gsc_decode: slice picked a lone warp while a gang claimed it");
    assert property (@(posedge clk) disable iff (!rst_ni)
                     sched_pick_valid_i[s] |-> lone_ready[warp_id(
        slice_t'(s), sched_pick_slot_i[s]
    )])
    else $error("gsc_decode: lone pick of a warp that is not ready");
  end
  assert property (@(posedge clk) disable iff (!rst_ni) adv_o.valid && live_q[adv_o.warp] |-> advpend_q[adv_o.warp])
  else $error("gsc_decode: advance sent twice");
  assert property (@(posedge clk) disable iff (!rst_ni) fault_o.valid |-> fault_o.group != '0)
  else $error("gsc_decode: fault without a group");

  // Load split
  for (genvar lane = 0; lane < 2; lane++) begin : g_lsplit_check
    logic ordered0;
    logic ordered1;

    assign ordered0 = pair_write[lane].write0 &&
        is_rejoin(pair_write[lane].dec0.pipe, pair_write[lane].dec0.invalid);
    assign ordered1 = pair_write[lane].write1 &&
        is_rejoin(pair_write[lane].dec1.pipe, pair_write[lane].dec1.invalid);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     pair_write[lane].valid && !pair_write[lane].fault &&
                     pair_write[lane].dec0.lsplit |-> pair_write[lane].ctrl &&
                     !pair_write[lane].write1)
    else $error("gsc_decode: instruction buffered behind a split-check load");
    assert property (@(posedge clk) disable iff (!rst_ni)
                     pair_write[lane].valid && packet[lane].lsplit |->
                     !ordered0 && !ordered1)
    else $error("gsc_decode: ordered or invalid instruction buffered for a load-split member");
    assert property (@(posedge clk) disable iff (!rst_ni)
                     pair_write[lane].valid && packet[lane].lsplit |-> packet[lane].width == GangOne)
    else $error("gsc_decode: load-split member fetched as a gang");
  end
  assert property (@(posedge clk) disable iff (!rst_ni) adv_o.valid && adv_o.park |-> !adv_o.ctrl)
  else $error("gsc_decode: park advance marked as a control stop");

  // Registered gang hold against the hold of the same cycle
  logic [MaxSlices-1:0] ord_full_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) ord_full_q <= '0;
    else ord_full_q <= sched_ord_full_next_i;
  end

  for (genvar t = 0; t < MaxSlots; t++) begin : g_hold_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     four_ready[t] |-> four_held[t] == (lsu_head[t] && ord_full_q != '0))
    else $error("gsc_decode: registered hold of the gang of four at slot %0d out of step", t);
    for (genvar p = 0; p < 2; p++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_ni)
                       pair_ready[p][t] |->
                       pair_held[p][t] == (lsu_head[2*p*MaxSlots+t] && ord_full_q[2*p+:2] != '0))
      else $error("gsc_decode: registered hold of pair %0d at slot %0d out of step", p, t);
    end
  end
  for (genvar w = 0; w < MaxWarps; w++) begin : g_dead_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     live_q[w] |-> killing[w] == (cta_dead_i[cta_q[w]] || (kill_i.valid && cta_q[w] == kill_i.cta)))
    else $error("gsc_decode: registered dead bit of warp %0d out of step", w);
  end
`endif

endmodule
