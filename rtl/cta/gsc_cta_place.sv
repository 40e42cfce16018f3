// Placement engine of the CTA unit. We place a CTA as a sequence of units (a
// gang of four, a gang of two or a lone warp), one unit per three-cycle search
// round, and commit the claims only when every unit found room. Then we zero
// the rows and granules and initialize the warps one per cycle.
module gsc_cta_place
  import gsc_pkg::*;
  import gsc_cta_pkg::*;
#(
    parameter gsc_cfg_t Cfg = GscFullCfg
) (
    input logic clk,
    input logic rst_ni,

    // Placement request
    input  logic          start_i,
    input  cta_t          start_cta_i,
    input  logic    [7:0] start_warps_i,
    input  lmask_t        start_last_live_i,
    input  logic    [4:0] start_row_count_i,
    input  logic    [2:0] start_gang_size_i,
    input  logic    [6:0] start_granules_i,
    input  pc_t           start_pc_i,
    input  policy_t       start_policy_i,
    input  logic          start_invalidate_i,
    output logic          idle_o,
    output logic          placed_o,
    output logic    [6:0] placed_smem_base_o,
    output logic          init_done_o,
    input  kill_t         kill_i,
    input  logic          abort_i,

    // Release of a finished CTA
    input  logic       free_valid_i,
    input  cta_t       free_cta_i,
    input  logic [4:0] free_row_count_i,
    input  logic [6:0] free_smem_base_i,
    input  logic [6:0] free_granules_i,
    output logic       free_ready_o,
    output logic       freed_o,
    output cta_t       freed_cta_o,

    // Warp table
    output warp_vec_t                warp_valid_o,
    output cta_t      [MaxWarps-1:0] warp_cta_o,
    output warp_vec_t                warp_seen_o,
    input  warp_vec_t                warp_live_i,

    // Zeroing and init
    output rf_clear_t   [MaxSlices-1:0] rf_clear_o,
    input  logic        [MaxSlices-1:0] rf_clear_done_i,
    output smem_clear_t                 smem_clear_o,
    input  logic                        smem_clear_done_i,
    output logic                        inv_req_o,
    input  logic                        inv_done_i,
    output warp_init_t                  warp_init_o
);

  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned NumSlots = Cfg.warps_per_slice;
  localparam int unsigned NumRows = 256;
  localparam int unsigned NumGranules = Cfg.smem_bytes / SmemGranule;
  localparam int unsigned ListDepth = MaxThreads / Lanes;

  typedef enum logic [2:0] {
    PlaceIdle,
    PlaceSearch,
    PlaceWait,
    PlaceCommit,
    PlacePrep,
    PlaceInit
  } place_state_e;

  function automatic logic [NumRows-1:0] row_span(row_t base, logic [4:0] count);
    logic [NumRows-1:0] ones;
    ones = (NumRows'(1) << count) - NumRows'(1);
    return ones << base;
  endfunction

  function automatic logic [63:0] granule_span(logic [6:0] base, logic [6:0] count);
    logic [63:0] ones;
    ones = count[6] ? '1 : (64'(1) << count) - 64'(1);
    return ones << base;
  endfunction

  // Slots and granules present
  logic [MaxSlices-1:0][MaxSlots-1:0] slot_exists;
  logic [63:0] granule_exists;

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      for (int t = 0; t < MaxSlots; t++) begin
        slot_exists[s][t] = (s < NumSlices) && (t < NumSlots);
      end
    end
    for (int g = 0; g < 64; g++) granule_exists[g] = (g < NumGranules);
  end

  // State
  place_state_e state;
  logic [1:0] round_phase;
  logic retry_armed;

  cta_t cta;
  logic [7:0] warps;
  lmask_t last_live;
  logic [4:0] row_count;
  logic [2:0] gang_size;
  logic [6:0] granules;
  pc_t entry_pc;
  policy_t policy;
  logic invalidate;
  logic [7:0] next_warp;
  logic stopped;

  logic [MaxSlices-1:0][NumRows-1:0] row_free;
  logic [MaxSlices-1:0][NumRows-1:0] row_claim;
  logic [63:0] granule_free;
  logic [63:0] granule_claim;
  logic [6:0] smem_base;

  logic [MaxSlices-1:0][MaxSlots-1:0] warp_valid;
  logic [MaxSlices-1:0][MaxSlots-1:0] warp_claim;
  logic [MaxSlices-1:0][MaxSlots-1:0] warp_seen;
  cta_t [MaxSlices-1:0][MaxSlots-1:0] warp_cta;
  row_t [MaxSlices-1:0][MaxSlots-1:0] warp_row;

  warp_t [ListDepth-1:0] list_warp;
  gang_e [ListDepth-1:0] list_gang;
  smask_t [ListDepth-1:0] list_members;

  // Search results
  logic [2:0] unit_q;
  logic pick_ok_q;
  smask_t pick_slices_q;
  slot_t pick_slot_q;
  slot_t [MaxSlices-1:0] pick_lone_slot_q;
  row_t [MaxSlices-1:0] pick_row_q;
  logic granule_ok_q;
  logic [6:0] granule_base_q;

  // Prep
  logic [MaxSlices-1:0][MaxSlots-1:0] clear_pending;
  logic [MaxSlices-1:0] clear_waiting;
  logic smem_waiting;
  logic inv_waiting;

  // Free walk
  logic walk_active;
  cta_t walk_cta;
  logic [4:0] walk_row_count;

  // Search stages
  logic [7:0] warps_left;
  logic [2:0] unit_now;
  logic [MaxSlices-1:0][NumRows-1:0] row_avail;
  logic [MaxSlices-1:0][MaxSlots-1:0] slot_avail;
  logic [MaxSlices-1:0][5:0] slot_load;

  assign warps_left = warps - next_warp;

  always_comb begin
    if (gang_size == 3'd4 && warps_left >= 8'd4) unit_now = 3'd4;
    else if (gang_size >= 3'd2 && warps_left >= 8'd2) unit_now = 3'd2;
    else unit_now = 3'd1;
    for (int s = 0; s < MaxSlices; s++) begin
      row_avail[s]  = (s < NumSlices) ? row_free[s] & ~row_claim[s] : '0;
      slot_avail[s] = ~warp_valid[s] & ~warp_claim[s] & slot_exists[s];
      slot_load[s]  = 6'($countones(warp_valid[s] | warp_claim[s]));
    end
  end

  gsc_cta_search u_search (
      .clk,
      .sample_i       (state == PlaceSearch && round_phase == 2'd0),
      .pick_i         (state == PlaceSearch && round_phase == 2'd1),
      .unit_i         (unit_now),
      .row_count_i    (row_count),
      .granules_i     (granules),
      .row_avail_i    (row_avail),
      .slot_avail_i   (slot_avail),
      .slot_load_i    (slot_load),
      .granule_avail_i(granule_free & ~granule_claim & granule_exists),
      .unit_o         (unit_q),
      .ok_o           (pick_ok_q),
      .slices_o       (pick_slices_q),
      .slot_o         (pick_slot_q),
      .lone_slot_o    (pick_lone_slot_q),
      .row_o          (pick_row_q),
      .granule_ok_o   (granule_ok_q),
      .granule_base_o (granule_base_q)
  );

  // Claim, commit, prep and init
  logic first_round;
  logic round_ok;
  logic [2:0] unit_size;
  logic prep_done;
  logic init_last;
  logic [6:0] init_index;
  warp_t init_warp;
  logic kill_hit;

  assign first_round = (next_warp == 8'd0);
  assign round_ok = pick_ok_q && (!first_round || granule_ok_q);
  assign kill_hit = kill_i.valid && kill_i.cta == cta;

  assign unit_size = unit_q;

  assign prep_done = (clear_pending == '0) && (clear_waiting == '0) && !smem_waiting &&
      !inv_waiting;
  assign init_index = next_warp[6:0];
  assign init_warp = list_warp[init_index];
  assign init_last = (next_warp + 8'd1 == warps);

  // Free walk per slice
  logic [MaxSlices-1:0][MaxSlots-1:0] walk_member;
  logic [MaxSlices-1:0] walk_hit;
  slot_t [MaxSlices-1:0] walk_slot;

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      for (int t = 0; t < MaxSlots; t++) begin
        walk_member[s][t] = walk_active && warp_valid[s][t] && warp_cta[s][t] == walk_cta;
      end
      walk_hit[s]  = |walk_member[s];
      walk_slot[s] = first32(walk_member[s]);
    end
  end

  logic commit;
  logic [MaxSlices-1:0][NumRows-1:0] row_release;
  logic [63:0] granule_release;

  assign commit = state == PlaceCommit;

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      row_release[s] = (walk_active && walk_hit[s]) ?
          row_span(warp_row[s][walk_slot[s]], walk_row_count) : '0;
    end
    granule_release = (free_valid_i && !walk_active) ?
        granule_span(free_smem_base_i, free_granules_i) : '0;
  end

  // Per-slice register clears
  logic  [MaxSlices-1:0] clear_issue;
  slot_t [MaxSlices-1:0] clear_slot;

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      clear_slot[s]  = first32(clear_pending[s]);
      clear_issue[s] = state == PlacePrep && !clear_waiting[s] && (|clear_pending[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= PlaceIdle;
      round_phase <= '0;
      retry_armed <= 1'b0;
      cta <= '0;
      warps <= '0;
      last_live <= '0;
      row_count <= '0;
      gang_size <= '0;
      granules <= '0;
      entry_pc <= '0;
      policy <= '0;
      invalidate <= 1'b0;
      next_warp <= '0;
      stopped <= 1'b0;
      row_free <= '1;
      row_claim <= '0;
      granule_free <= '1;
      granule_claim <= '0;
      smem_base <= '0;
      warp_valid <= '0;
      warp_claim <= '0;
      warp_seen <= '0;
      warp_cta <= '0;
      clear_pending <= '0;
      clear_waiting <= '0;
      smem_waiting <= 1'b0;
      inv_waiting <= 1'b0;
      walk_active <= 1'b0;
      walk_cta <= '0;
      walk_row_count <= '0;
      placed_o <= 1'b0;
      placed_smem_base_o <= '0;
      init_done_o <= 1'b0;
      freed_o <= 1'b0;
      freed_cta_o <= '0;
      rf_clear_o <= '0;
      smem_clear_o <= '0;
      inv_req_o <= 1'b0;
      warp_init_o <= '0;
    end else begin
      placed_o <= 1'b0;
      init_done_o <= 1'b0;
      freed_o <= 1'b0;
      smem_clear_o.valid <= 1'b0;
      warp_init_o.valid <= 1'b0;
      for (int s = 0; s < MaxSlices; s++) rf_clear_o[s].valid <= 1'b0;

      // Seen-live flags
      for (int s = 0; s < MaxSlices; s++) begin
        for (int t = 0; t < MaxSlots; t++) begin
          if (warp_live_i[s*MaxSlots+t]) warp_seen[s][t] <= 1'b1;
        end
      end

      // Free maps
      for (int s = 0; s < MaxSlices; s++) begin
        row_free[s] <= (row_free[s] | row_release[s]) & ~(commit ? row_claim[s] : '0);
      end
      granule_free <= (granule_free | granule_release) & ~(commit ? granule_claim : '0);

      // Free walk
      if (free_valid_i && !walk_active) begin
        walk_active <= 1'b1;
        walk_cta <= free_cta_i;
        walk_row_count <= free_row_count_i;
      end
      if (walk_active) begin
        for (int s = 0; s < MaxSlices; s++) begin
          if (walk_hit[s]) begin
            warp_valid[s][walk_slot[s]] <= 1'b0;
            warp_seen[s][walk_slot[s]]  <= 1'b0;
          end
        end
        if (walk_hit == '0) begin
          walk_active <= 1'b0;
          freed_o <= 1'b1;
          freed_cta_o <= walk_cta;
          retry_armed <= 1'b1;
        end
      end

      unique case (state)
        PlaceIdle: begin
          if (start_i && !abort_i) begin
            state <= PlaceSearch;
            round_phase <= '0;
            retry_armed <= 1'b0;
            cta <= start_cta_i;
            warps <= start_warps_i;
            last_live <= start_last_live_i;
            row_count <= start_row_count_i;
            gang_size <= start_gang_size_i;
            granules <= start_granules_i;
            entry_pc <= start_pc_i;
            policy <= start_policy_i;
            invalidate <= start_invalidate_i;
            next_warp <= '0;
            stopped <= 1'b0;
          end
        end

        PlaceSearch: begin
          round_phase <= (round_phase == 2'd2) ? 2'd0 : round_phase + 2'd1;
          if (round_phase == 2'd2) begin
            if (round_ok) begin
              if (first_round) begin
                smem_base <= granule_base_q;
                granule_claim <= granule_span(granule_base_q, granules);
              end
              for (int s = 0; s < MaxSlices; s++) begin
                if (pick_slices_q[s]) begin
                  automatic slot_t slot = (unit_q == 3'd1) ? pick_lone_slot_q[s] : pick_slot_q;
                  warp_claim[s][slot] <= 1'b1;
                  warp_cta[s][slot] <= cta;
                  row_claim[s] <= row_claim[s] | row_span(pick_row_q[s], row_count);
                end
              end
              next_warp <= next_warp + 8'(unit_size);
              if (next_warp + 8'(unit_size) >= warps) state <= PlaceCommit;
            end else begin
              state <= PlaceWait;
              next_warp <= '0;
              warp_claim <= '0;
              row_claim <= '0;
              granule_claim <= '0;
            end
          end
        end

        PlaceWait: begin
          if (retry_armed) begin
            retry_armed <= 1'b0;
            state <= PlaceSearch;
            round_phase <= '0;
          end
        end

        PlaceCommit: begin
          for (int s = 0; s < MaxSlices; s++) begin
            for (int t = 0; t < MaxSlots; t++) begin
              if (warp_claim[s][t]) begin
                warp_valid[s][t] <= 1'b1;
                warp_seen[s][t]  <= 1'b0;
              end
            end
          end
          clear_pending <= warp_claim;
          warp_claim <= '0;
          row_claim <= '0;
          granule_claim <= '0;
          placed_o <= 1'b1;
          placed_smem_base_o <= smem_base;
          next_warp <= '0;
          state <= PlacePrep;
          if (granules != '0) begin
            smem_clear_o <= '{valid: 1'b1, granule_base: smem_base, granule_count: granules};
            smem_waiting <= 1'b1;
          end
          if (invalidate) begin
            inv_req_o   <= 1'b1;
            inv_waiting <= 1'b1;
          end
        end

        PlacePrep: begin
          for (int s = 0; s < MaxSlices; s++) begin
            if (clear_issue[s]) begin
              rf_clear_o[s] <= '{
                  valid: 1'b1,
                  row_base: warp_row[s][clear_slot[s]],
                  row_count: row_count
              };
              clear_waiting[s] <= 1'b1;
              clear_pending[s][clear_slot[s]] <= 1'b0;
            end else if (rf_clear_done_i[s]) begin
              clear_waiting[s] <= 1'b0;
            end
          end
          if (smem_clear_done_i) smem_waiting <= 1'b0;
          if (inv_done_i) begin
            inv_req_o   <= 1'b0;
            inv_waiting <= 1'b0;
          end
          if (prep_done) state <= PlaceInit;
        end

        PlaceInit: begin
          if (stopped || kill_hit) begin
            state <= PlaceIdle;
            init_done_o <= 1'b1;
          end else begin
            warp_init_o <= '{
                valid: 1'b1,
                warp: init_warp,
                cta: cta,
                pc: entry_pc,
                live: init_last ? last_live : '1,
                row_base: warp_row[init_warp[6:5]][init_warp[4:0]],
                row_count: row_count,
                tid_base: tid_t'({init_index, 3'b000}),
                gang: list_gang[init_index],
                members: list_members[init_index],
                policy: policy
            };
            warp_seen[init_warp[6:5]][init_warp[4:0]] <= 1'b0;
            next_warp <= next_warp + 8'd1;
            if (init_last) begin
              state <= PlaceIdle;
              init_done_o <= 1'b1;
            end
          end
        end

        default: state <= PlaceIdle;
      endcase

      // Kill during prep
      if (kill_hit && state == PlacePrep) stopped <= 1'b1;

      // A local reset drops the CTA in progress, because the core reset follows.
      if (abort_i) begin
        state <= PlaceIdle;
        warp_claim <= '0;
        row_claim <= '0;
        granule_claim <= '0;
        clear_pending <= '0;
        clear_waiting <= '0;
        smem_waiting <= 1'b0;
        inv_waiting <= 1'b0;
        inv_req_o <= 1'b0;
      end
    end
  end

  // Datapath without reset
  always_ff @(posedge clk) begin
    if (state == PlaceSearch && round_phase == 2'd2 && round_ok) begin
      for (int s = 0; s < MaxSlices; s++) begin
        if (pick_slices_q[s]) begin
          automatic slot_t slot = (unit_q == 3'd1) ? pick_lone_slot_q[s] : pick_slot_q;
          automatic logic [6:0] member;
          automatic gang_e gang;
          case (unit_q)
            3'd4: begin
              member = next_warp[6:0] + 7'(s);
              gang   = GangFour;
            end
            3'd2: begin
              member = next_warp[6:0] + 7'(s & 1);
              gang   = GangTwo;
            end
            default: begin
              member = next_warp[6:0];
              gang   = GangOne;
            end
          endcase
          warp_row[s][slot] <= pick_row_q[s];
          list_warp[member] <= warp_id(2'(s), slot);
          list_gang[member] <= gang;
          list_members[member] <= pick_slices_q;
        end
      end
    end
  end

  assign idle_o = (state == PlaceIdle);
  assign free_ready_o = !walk_active;

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      for (int t = 0; t < MaxSlots; t++) begin
        warp_valid_o[s*MaxSlots+t] = warp_valid[s][t];
        warp_seen_o[s*MaxSlots+t]  = warp_seen[s][t];
        warp_cta_o[s*MaxSlots+t]   = warp_cta[s][t];
      end
    end
  end

`ifndef SYNTHESIS
  // The lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  for (genvar s = 0; s < MaxSlices; s++) begin : g_assert_slice
    assert property (@(posedge clk) disable iff (!rst_ni) (row_claim[s] & ~row_free[s]) == '0)
    else $error("gsc_cta_place: claimed row %0d is not free", s);
    assert property (@(posedge clk) disable iff (!rst_ni) (warp_claim[s] & warp_valid[s]) == '0)
    else $error("gsc_cta_place: claimed slot already in use in slice %0d", s);
    assert property (@(posedge clk) disable iff (!rst_ni) (warp_valid[s] & ~slot_exists[s]) == '0)
    else $error("gsc_cta_place: slot outside the build in slice %0d", s);
  end
  assert property (@(posedge clk) disable iff (!rst_ni) (granule_claim & ~granule_free) == '0)
  else $error("gsc_cta_place: claimed granule is not free");
  assert property (@(posedge clk) disable iff (!rst_ni) start_i |-> state == PlaceIdle)
  else $error("gsc_cta_place: start while busy");
  assert property (@(posedge clk) disable iff (!rst_ni) free_valid_i |-> !walk_active)
  else $error("gsc_cta_place: free while a walk is active");

  // Gang leader first
  logic [MaxSlices-1:0][MaxSlots-1:0] init_seen;
  slice_t init_slice;
  slice_t lead_slice;

  assign init_slice = warp_init_o.warp[6:5];
  assign lead_slice = (warp_init_o.gang == GangFour) ? 2'd0 : (init_slice & 2'd2);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen <= '0;
    end else begin
      if (commit) init_seen <= init_seen & ~warp_claim;
      if (warp_init_o.valid) init_seen[init_slice][warp_init_o.warp[4:0]] <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni)
                   (warp_init_o.valid && warp_init_o.gang != GangOne && init_slice != lead_slice)
                   |-> init_seen[lead_slice][warp_init_o.warp[4:0]])
  else $error("gsc_cta_place: gang member initialized before its leader");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
