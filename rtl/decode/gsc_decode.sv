// Decode stage with the instruction buffer of every narrow warp. Each fetched
// pair fills two buffer entries, and a joined gang's pair sits in its leader's
// entries. Every cycle we check each head for register, memory and
// ordered-path hazards, and ready gangs go to their slices ahead of lone warps.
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
    // This cycle's kill is only checked against the registered match.
    input gsc_pkg::kill_t      kill_i,
    input gsc_pkg::kill_t      kill_next_i,
    input gsc_pkg::cta_vec_t   cta_dead_i,
    input gsc_pkg::kill_t      cta_freed_i,

    input gsc_pkg::sb_clear_t [gsc_pkg::MaxSlices-1:0][gsc_pkg::NumBanks-1:0] sb_clear_i,
    input gsc_pkg::coll_src_t [gsc_pkg::MaxSlices-1:0][7:0] coll_src_i,
    input gsc_pkg::warp_vec_t mem_pass_i,
    input logic quiesce_i,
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
    output logic            [gsc_pkg::MaxSlices-1:0]                        sched_take_o,
    output logic            [gsc_pkg::MaxSlices-1:0]                        sched_init_valid_o,
    output gsc_pkg::slot_t                                                  sched_init_slot_o,
    output logic            [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] sched_kill_slots_o,
    input  logic            [gsc_pkg::MaxSlices-1:0]                        sched_pick_valid_i,
    input  gsc_pkg::slot_t  [gsc_pkg::MaxSlices-1:0]                        sched_pick_slot_i,
    input  logic            [gsc_pkg::MaxSlices-1:0]                        sched_coll_free_i,
    input  gsc_pkg::issue_t [gsc_pkg::MaxSlices-1:0]                        sched_stage_i,
    input  logic            [gsc_pkg::MaxSlices-1:0]                        sched_starve_i,
    input  logic            [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] sched_gang_starve_i,
    input  logic            [gsc_pkg::MaxSlices-1:0]                        sched_ord_full_next_i,
    input  logic            [gsc_pkg::MaxSlices-1:0]                        sched_stalled_i,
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

  // Decoded pair write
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
  pc_t [MaxWarps-1:0] pc_q;
  split_t [MaxWarps-1:0] split_q;
  gmask_t mask_q[MaxWarps];
  gang_e [MaxWarps-1:0] width_q;
  logic [MaxWarps-1:0][1:0] resp_q;
  cta_t [MaxWarps-1:0] cta_q;
  warp_vec_t live_q;
  warp_vec_t halted_q;
  warp_vec_t memwait_q;
  warp_vec_t ordwait_q;
  warp_vec_t lsplit_en_q;
  warp_vec_t leader_q;

  logic [1:0] ent_valid_d[MaxWarps];
  logic [1:0] ent_fault_d[MaxWarps];
  dec_t ent_dec_d[MaxWarps][2];
  pc_t [MaxWarps-1:0] pc_d;
  split_t [MaxWarps-1:0] split_d;
  gmask_t mask_d[MaxWarps];
  gang_e [MaxWarps-1:0] width_d;
  logic [MaxWarps-1:0][1:0] resp_d;
  cta_t [MaxWarps-1:0] cta_d;
  warp_vec_t live_d;
  warp_vec_t halted_d;
  warp_vec_t memwait_d;
  warp_vec_t ordwait_d;
  warp_vec_t lsplit_en_d;
  warp_vec_t leader_d;

  warp_vec_t warp_used;

  // We set both flops a cycle ahead from the next kill and the warp's next
  // CTA, to keep the CTA compare off the issue path. They are checked every
  // cycle because an init can land in the kill cycle.
  warp_vec_t killing;
  warp_vec_t kill_hit_q;
  warp_vec_t dead_q;

  assign killing = kill_hit_q | dead_q;

  // Halts, kills, frees and placements
  warp_vec_t lsu_halt;
  warp_vec_t killed;
  warp_vec_t placed;
  warp_vec_t freed;

  always_comb begin
    lsu_halt = '0;
    for (int s = 0; s < MaxSlices; s++) begin
      automatic warp_t warp = warp_id(slice_t'(s), lsu_fault_i.slot);
      lsu_halt[warp] = lsu_fault_i.valid && lsu_fault_i.group[s] && live_q[warp] &&
          cta_q[warp] == lsu_fault_i.cta;
    end
    for (int w = 0; w < MaxWarps; w++) begin
      killed[w] = live_q[w] && killing[w];
      placed[w] = warp_init_i.valid && warp_init_i.warp == warp_t'(w);
      freed[w]  = cta_freed_i.valid && cta_q[w] == cta_freed_i.cta;
    end
  end

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      warp_used[w] = ((w / MaxSlots) < Slices) && ((w % MaxSlots) < Slots);
    end
  end

  // Fetched pairs
  fetch_pkt_t  packet    [2];
  pair_write_t pair_write[2];

  assign packet[0] = fetch_i;
  assign packet[1] = fetch_odd_i;

  for (genvar lane = 0; lane < 2; lane++) begin : g_pair
    gsc_decode_pair u_pair (
        .packet_i   (packet[lane]),
        .live_i     (live_q[packet[lane].warp]),
        .halted_i   (halted_q[packet[lane].warp]),
        .lsplit_en_i(lsplit_en_q[packet[lane].warp]),
        .valid_o    (pair_write[lane].valid),
        .write0_o   (pair_write[lane].write0),
        .write1_o   (pair_write[lane].write1),
        .fault_o    (pair_write[lane].fault),
        .dec0_o     (pair_write[lane].dec0),
        .dec1_o     (pair_write[lane].dec1),
        .next_pc_o  (pair_write[lane].next_pc),
        .ctrl_o     (pair_write[lane].ctrl),
        .park_o     (pair_write[lane].park)
    );

    assign pair_write[lane].warp = packet[lane].warp;
    assign pair_write[lane].pc   = packet[lane].pc;
  end

  // Buffer heads and hazards
  warp_vec_t head_valid;
  warp_vec_t head_fault;
  logic head_index[MaxWarps];
  dec_t head_dec[MaxWarps];
  warp_vec_t hazard_free;
  warp_vec_t lsu_head;
  warp_vec_t load_store_head;

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      head_index[w] = !ent_valid_q[w][0];
      head_valid[w] = (ent_valid_q[w] != 2'b00) && warp_used[w];
      head_dec[w] = ent_dec_q[w][head_index[w]];
      head_fault[w] = ent_fault_q[w][head_index[w]] || head_dec[w].invalid;
      lsu_head[w] = lsu_path(head_dec[w].pipe, head_dec[w].op);
      load_store_head[w] = load_store(head_dec[w].op);
    end
  end

  // The issue masks read a copy of the head valid flags. The buffer flags
  // fan out into every head, and their buffers lay on the path through the
  // schedulers' picks.
  warp_vec_t head_valid_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= '0;
    end else begin
      for (int w = 0; w < MaxWarps; w++) begin
        head_valid_q[w] <= (ent_valid_d[w] != 2'b00) && warp_used[w];
      end
    end
  end

  function automatic logic is_ordered(pipe_e pipe);
    return pipe == PipeMem || pipe == PipeCtrl;
  endfunction

  reg_vec_t [MaxWarps-1:0] sb_q;

  // Member heads against the leader
  /* verilator lint_off UNUSEDSIGNAL */
  // Hazards look at the register fields only
  dec_t effective[MaxWarps];
  /* verilator lint_on UNUSEDSIGNAL */

  // A halted member counts as free, and its slice issues the gang's
  // instructions with no lanes.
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

      // We allow one ordered instruction per warp in the collectors, because
      // another split of the warp may reach a branch or memory access meanwhile.
      gang_free[w] = warp_used[w] && live_q[w] && !memwait_q[w] && !raw && !war &&
          !(ordwait_q[w] && is_ordered(effective[w].pipe)) && !killing[w];
      hazard_free[w] = gang_free[w] && !halted_q[w];
    end
  end

  // Issue
  warp_vec_t lone_ready;

  logic  [MaxSlices-1:0] gang_load;
  slot_t [MaxSlices-1:0] gang_slot;
  warp_t [MaxSlices-1:0] gang_leader;
  logic                  take_four;
  slot_t                 four_slot;
  slot_t [1:0]           pair_slot;

  gsc_decode_issue #(
      .Cfg(Cfg)
  ) u_issue (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .head_valid_i     (head_valid_q),
      .head_fault_i     (head_fault),
      .width_i          (width_q),
      .gang_free_i      (gang_free),
      .hazard_free_i    (hazard_free),
      .killing_i        (killing),
      .lsu_head_i       (lsu_head),
      .load_store_head_i(load_store_head),
      .lone_ready_o     (lone_ready),
      .gang_ready_o     (sched_gang_ready_o),
      .pick_valid_i     (sched_pick_valid_i),
      .pick_slot_i      (sched_pick_slot_i),
      .can_take_i       (sched_take_o),
      .starve_i         (sched_starve_i),
      .gang_starve_i    (sched_gang_starve_i),
      .ord_full_next_i  (sched_ord_full_next_i),
      .stalled_i        (sched_stalled_i),
      .ord_claim_o      (sched_ord_claim_o),
      .gang_held_o      (sched_gang_held_o),
      .gang_held_here_o (sched_gang_held_here_o),
      .gang_held_other_o(sched_gang_held_other_o),
      .gang_load_o      (gang_load),
      .gang_slot_o      (gang_slot),
      .gang_leader_o    (gang_leader),
      .take_four_o      (take_four),
      .four_slot_o      (four_slot),
      .pair_slot_o      (pair_slot)
  );

  always_comb begin
    sched_ready_o = lone_ready;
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

  // Gang instructions

  // Each slice's instruction is built from the candidate gang of four and
  // the candidate pair before the take is known, so the take only selects.
  issue_t [MaxSlices-1:0] four_issue;
  issue_t [MaxSlices-1:0] pair_issue;

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      warp_t four_leader;
      warp_t pair_leader;
      four_leader = warp_id(2'd0, four_slot);
      pair_leader = warp_id(slice_t'(s & 2), pair_slot[s/2]);
      four_issue[s] = '{
          valid: 1'b1,
          slot: four_slot,
          split: split_q[four_leader],
          pc: pc_q[four_leader],
          mask: halted_q[warp_id(slice_t'(s), four_slot)] ? '0 :
              mask_q[four_leader][s*Lanes+:Lanes],
          dec: head_dec[four_leader],
          group: smask_t'(4'hf)
      };
      pair_issue[s] = '{
          valid: 1'b1,
          slot: pair_slot[s/2],
          split: split_q[pair_leader],
          pc: pc_q[pair_leader],
          mask: halted_q[warp_id(slice_t'(s), pair_slot[s/2])] ? '0 :
              mask_q[pair_leader][(s%2)*Lanes+:Lanes],
          dec: head_dec[pair_leader],
          group: smask_t'(2'b11) << (s & 2)
      };
      sched_gang_o[s] = take_four ? four_issue[s] : pair_issue[s];
      sched_gang_o[s].valid = gang_load[s];
    end
  end

  // Stage release and take

  // A killed instruction leaves the stage without issue, and without go the
  // slice takes again only once the stage is empty, to keep the kill match
  // off the gang pick.
  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      sched_go_o[s] = ((sched_coll_free_i | ~sched_stage_i[s].group) == '1);
      sched_take_o[s] = (s < Slices) && !quiesce_i && (!sched_stage_i[s].valid || sched_go_o[s]);
    end
  end

  // Busy warps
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

  // Faults at the buffer head

  // A fault waits until the instruction ahead of it has left the issue stage
  // and an earlier memory instruction has passed, which may fault first. A
  // warp of a CTA that is being killed sends no record, as it issues nothing.
  warp_vec_t fault_request;
  warp_vec_t fill_fault;
  gmask_t [MaxWarps-1:0] fault_mask;
  warp_t fault_warp;
  smask_t fault_group;

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      fault_request[w] = head_valid[w] && head_fault[w] && live_q[w] &&
          (!halted_q[w] || width_q[w] != GangOne) &&
          !memwait_q[w] && !stage_holds[w] && !killing[w];
      fill_fault[w] = ent_fault_q[w][head_index[w]];
      fault_mask[w] = mask_q[w];
    end
  end

  gsc_decode_fault u_fault (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .request_i   (fault_request),
      .fill_fault_i(fill_fault),
      .width_i     (width_q),
      .cta_i       (cta_q),
      .resp_i      (resp_q),
      .pc_i        (pc_q),
      .mask_i      (fault_mask),
      .halted_i    (halted_q),
      .warp_o      (fault_warp),
      .group_o     (fault_group),
      .fault_o     (fault_o)
  );

  // Advance events
  warp_vec_t adv_pending;
  warp_vec_t adv_pending_next;

  gsc_decode_adv u_adv (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .write_valid_i  ({pair_write[1].valid, pair_write[0].valid}),
      .write_warp_i   ({pair_write[1].warp, pair_write[0].warp}),
      .write_next_pc_i({pair_write[1].next_pc, pair_write[0].next_pc}),
      .write_ctrl_i   ({pair_write[1].ctrl, pair_write[0].ctrl}),
      .write_park_i   ({pair_write[1].park, pair_write[0].park}),
      .clear_i        (killed | placed),
      .split_i        (split_q),
      .adv_o          (adv_o),
      .pending_o      (adv_pending),
      .pending_next_o (adv_pending_next)
  );

  // Next state
  function automatic logic is_mem_wait(op_e op);
    unique case (op)
      OpLdg, OpStg, OpLds, OpSts, OpShfIdx, OpShfUp, OpShfDn, OpShfXor: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Each warp's next instruction is selected before the picks arrive, so the
  // picks only decide which warps issue.
  dec_t      [MaxSlices-1:0] gang_dec;
  dec_t      [ MaxWarps-1:0] issue_dec;
  warp_vec_t                 issue_here;
  warp_vec_t                 issue_mem;
  warp_vec_t                 issue_ordered;
  warp_vec_t                 issue_pop;

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) gang_dec[s] = sched_gang_o[s].dec;
    for (int w = 0; w < MaxWarps; w++) begin
      automatic int slice = w / MaxSlots;
      automatic slot_t slot = slot_t'(w % MaxSlots);
      issue_dec[w] = gang_load[slice] ? gang_dec[slice] : head_dec[w];
      issue_mem[w] = is_mem_wait(issue_dec[w].op);
      issue_ordered[w] = is_ordered(issue_dec[w].pipe);
      issue_here[w] = gang_load[slice] ? gang_slot[slice] == slot :
          sched_pick_valid_i[slice] && sched_pick_slot_i[slice] == slot;
      issue_pop[w] = issue_here[w] && (!gang_load[slice] || gang_leader[slice] == warp_t'(w));
    end
  end

  gsc_decode_sb u_sb (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .sb_clear_i    (sb_clear_i),
      .issue_i       (issue_here),
      .issue_dec_i   (issue_dec),
      .issue_mem_i   (issue_mem),
      .mem_drop_i    (lsu_halt),
      .clear_i       (killed | freed | placed),
      .pending_o     (sb_q)
  );

  // A leader keeps its gang's pair through an LSU fault while another member
  // with lanes in that pair runs on.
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
    end
    live_d = live_q;
    halted_d = halted_q;
    memwait_d = memwait_q & ~mem_pass_i;
    ordwait_d = ordwait_q;
    if (ord_gnt_i.valid) begin
      for (int s = 0; s < MaxSlices; s++) begin
        if (ord_gnt_i.group[s]) ordwait_d[warp_id(slice_t'(s), ord_gnt_i.slot)] = 1'b0;
      end
    end
    lsplit_en_d = lsplit_en_q;
    leader_d = leader_q;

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
      end
    end

    // Pop the issued heads
    for (int w = 0; w < MaxWarps; w++) begin
      if (issue_pop[w]) begin
        if (ent_valid_q[w][0]) begin
          ent_valid_d[w][0] = 1'b0;
          pc_d[w] = pc_q[w] + InstrBytes;
        end else begin
          ent_valid_d[w][1] = 1'b0;
        end
      end
    end
    for (int w = 0; w < MaxWarps; w++) begin
      if (issue_here[w]) begin
        if (issue_mem[w]) memwait_d[w] = 1'b1;
        if (issue_ordered[w]) ordwait_d[w] = 1'b1;
      end
    end

    // Faulted head halts its group
    if (fault_request != '0) begin
      ent_valid_d[fault_warp] = 2'b00;
      for (int s = 0; s < MaxSlices; s++) begin
        if (fault_group[s]) halted_d[warp_id(slice_t'(s), fault_warp[4:0])] = 1'b1;
      end
    end

    // Halt on an LSU fault
    for (int s = 0; s < MaxSlices; s++) begin
      automatic warp_t warp = warp_id(slice_t'(s), lsu_fault_i.slot);
      if (lsu_halt[warp]) begin
        halted_d[warp] = 1'b1;
        if (!lsu_keep[s]) ent_valid_d[warp] = 2'b00;
        memwait_d[warp] = 1'b0;
      end
    end

    // Kills, also of dead CTAs
    for (int w = 0; w < MaxWarps; w++) begin
      if (killed[w]) begin
        live_d[w] = 1'b0;
        ent_valid_d[w] = 2'b00;
        memwait_d[w] = 1'b0;
        ordwait_d[w] = 1'b0;
      end
    end

    // Memory waits of freed CTAs
    memwait_d = memwait_d & ~freed;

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
      memwait_d[warp_init_i.warp] = 1'b0;
      ordwait_d[warp_init_i.warp] = 1'b0;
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
      end
      live_q <= '0;
      halted_q <= '0;
      memwait_q <= '0;
      ordwait_q <= '0;
      lsplit_en_q <= '0;
      leader_q <= '0;
      kill_hit_q <= '0;
      dead_q <= '0;
    end else begin
      for (int w = 0; w < MaxWarps; w++) begin
        ent_valid_q[w] <= ent_valid_d[w];
        width_q[w] <= width_d[w];
        cta_q[w] <= cta_d[w];
      end
      live_q <= live_d;
      halted_q <= halted_d;
      memwait_q <= memwait_d;
      ordwait_q <= ordwait_d;
      lsplit_en_q <= lsplit_en_d;
      leader_q <= leader_d;
      for (int w = 0; w < MaxWarps; w++) begin
        kill_hit_q[w] <= kill_next_i.valid && cta_d[w] == kill_next_i.cta;
        dead_q[w] <= cta_dead_i[cta_d[w]];
      end
    end
  end

  // Entry payload without reset
  always_ff @(posedge clk) begin
    for (int w = 0; w < MaxWarps; w++) begin
      ent_fault_q[w] <= ent_fault_d[w];
      ent_dec_q[w] <= ent_dec_d[w];
      pc_q[w] <= pc_d[w];
      split_q[w] <= split_d[w];
      mask_q[w] <= mask_d[w];
      resp_q[w] <= resp_d[w];
    end
  end

  // Outputs to fetch
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ibuf_empty_o <= '0;
    end else begin
      for (int w = 0; w < MaxWarps; w++) begin
        ibuf_empty_o[w] <= (ent_valid_d[w] == 2'b00) && !adv_pending_next[w] && live_d[w] &&
            (!halted_d[w] || leader_q[w]);
      end
    end
  end

  // Busy warps out
  //
  // We register the busy flag from the present scoreboard and waits only, so
  // the picks stay off it. A warp picked in the last cycle is then missing
  // from the flop for one cycle, and the scheduler's stage shows it instead.
  // A halted warp's scoreboard is left out, because it can hold the
  // destination of a faulted load that no writeback clears.
  warp_vec_t busy_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
    end else begin
      for (int w = 0; w < MaxWarps; w++) begin
        busy_q[w] <= (sb_q[w] != '0 && !halted_q[w]) || memwait_q[w] || stage_holds[w] ||
            collector_holds[w];
      end
    end
  end

  assign warp_busy_o = busy_q | stage_holds;

  // Checks
`ifndef SYNTHESIS
  for (genvar lane = 0; lane < 2; lane++) begin : g_pair_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     pair_write[lane].valid |-> ent_valid_q[pair_write[lane].warp] == 2'b00)
    else $error("gsc_decode: fetched pair for a warp whose buffer is not empty");
    assert property (@(posedge clk) disable iff (!rst_ni)
                     pair_write[lane].valid |-> !adv_pending[pair_write[lane].warp])
    else $error("gsc_decode: fetched pair before the previous advance went out");
  end
  assert property (@(posedge clk) disable iff (!rst_ni)
                   fetch_i.valid && fetch_odd_i.valid |-> fetch_i.warp != fetch_odd_i.warp)
  else $error("gsc_decode: both fetch lanes deliver to one warp");
  assert property (@(posedge clk) disable iff (!rst_ni) adv_o.valid && live_q[adv_o.warp] |-> adv_pending[adv_o.warp])
  else $error("gsc_decode: advance sent twice");

  // Fault records against the CTA unit's own dead bits and kill
  cta_vec_t doomed_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      doomed_q <= '0;
    end else begin
      doomed_q <= cta_dead_i;
      if (kill_i.valid) doomed_q[kill_i.cta] <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) fault_o.valid |-> !doomed_q[fault_o.cta])
  else $error("gsc_decode: fault record of a CTA killed when the record was picked");

  // Load split
  for (genvar lane = 0; lane < 2; lane++) begin : g_lsplit_check
    logic ordered0;
    logic ordered1;

    assign ordered0 = pair_write[lane].write0 &&
        (is_ordered(pair_write[lane].dec0.pipe) || pair_write[lane].dec0.invalid);
    assign ordered1 = pair_write[lane].write1 &&
        (is_ordered(pair_write[lane].dec1.pipe) || pair_write[lane].dec1.invalid);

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

  assert property (@(posedge clk) disable iff (!rst_ni) head_valid_q == head_valid)
  else $error("gsc_decode: copy of the head valid flags out of step");

  // Issue updates against the stage loads of the schedulers. A slice that
  // could take an instruction and holds one a cycle later has loaded it.
  warp_vec_t issue_q;
  logic [MaxSlices-1:0] take_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q <= '0;
      take_q  <= '0;
    end else begin
      issue_q <= issue_here;
      take_q  <= sched_take_o;
    end
  end

  for (genvar s = 0; s < MaxSlices; s++) begin : g_stage_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     (take_q[s] && sched_stage_i[s].valid) == (issue_q[s*MaxSlots+:MaxSlots] != '0))
    else $error("gsc_decode: issue update of slice %0d without a stage load, or a load without one", s);
    assert property (@(posedge clk) disable iff (!rst_ni)
                     take_q[s] && sched_stage_i[s].valid |->
                     issue_q[warp_id(slice_t'(s), sched_stage_i[s].slot)])
    else $error("gsc_decode: issue update of slice %0d for another slot than its stage load", s);
  end

  for (genvar w = 0; w < MaxWarps; w++) begin : g_dead_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     live_q[w] |-> killing[w] == (cta_dead_i[cta_q[w]] || (kill_i.valid && cta_q[w] == kill_i.cta)))
    else $error("gsc_decode: registered dead bit of warp %0d out of step", w);
  end
`endif

endmodule
