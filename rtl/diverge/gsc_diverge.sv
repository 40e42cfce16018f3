// The divergence unit keeps the split and merge tables of every narrow warp,
// in one RAM per slice (gsc_diverge_table), and each warp's running context in
// flops (gsc_diverge_warp). Branch, barrier and exit groups from the ordered
// path become table events. A ganged branch that is not uniform over the gang
// splits it until every live member has parked at the reconvergence PC, and a
// load split runs the members alone without reaching the tables.
module gsc_diverge
  import gsc_pkg::*;
  import gsc_diverge_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg
) (
    input  logic                       clk,
    /* verilator lint_off SYNCASYNCNET */  // the synchronous use is the assertions' disable
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // register rows and thread base belong to other units
    input  warp_init_t                 warp_init_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kill_t                      kill_i,
    input  fetch_adv_t                 adv_i,
    input  ord_group_t                 ord_i,
    input  kill_t                      bar_release_i,
    input  fault_t     [          1:0] fault_i,
    output fetch_ctx_t [ MaxWarps-1:0] ctx_o,
    output exit_evt_t  [MaxSlices-1:0] exit_o,
    output warp_vec_t                  warp_live_o,
    output warp_vec_t                  warp_blocked_o,
    output err_evt_t   [MaxSlices-1:0] err_o,
    output logic       [  MaxCtas-1:0] kill_req_o,
    output warp_vec_t                  event_busy_o,
    // gsc_gang_arb
    output logic       [MaxSlices-1:0] event_credit_o,
    output logic       [MaxSlices-1:0][2:0] event_entries_o,
    // gsc_gang
    input  warp_vec_t                  gang_joined_i,
    input  warp_vec_t                  gang_hold_i,
    input  gang_e      [ MaxWarps-1:0] gang_width_i,
    output br_res_t    [MaxSlices-1:0] br_res_o,
    // gsc_decode
    input  warp_vec_t                  ibuf_empty_i,
    input  warp_vec_t                  warp_busy_i,
    // gsc_lsu
    input  lsplit_res_t                lsplit_i
);

  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned NumSlots = Cfg.warps_per_slice;

  // Ordered-path resolution
  ord_res_t [MaxSlices-1:0] res_q;
  cta_vec_t                 epoch_q;
  logic                     gang_diverges;

  gsc_diverge_resolve #(
      .Cfg(Cfg)
  ) u_resolve (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .ord_i          (ord_i),
      .bar_release_i  (bar_release_i),
      .res_o          (res_q),
      .epoch_o        (epoch_q),
      .gang_diverges_o(gang_diverges),
      .br_res_o       (br_res_o)
  );

  // Per-warp state, left unread in the upper slices of a reduced build
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [MaxSlices-1:0][MaxSlots-1:0] ctx_valid_w;
  split_t [MaxSlices-1:0][MaxSlots-1:0] ctx_split_w;
  pc_t    [MaxSlices-1:0][MaxSlots-1:0] ctx_pc_w;
  lmask_t [MaxSlices-1:0][MaxSlots-1:0] ctx_mask_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] ctx_linked_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] ctx_stop_valid_w;
  pc_t    [MaxSlices-1:0][MaxSlots-1:0] ctx_stop_pc_w;
  lmask_t [MaxSlices-1:0][MaxSlots-1:0] live_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] running_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] dead_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] drop_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] merge_en_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] epoch_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] init_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] park_req_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] rejoin_req_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] busy_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] entry_busy_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] halting_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] halt_done_w;
  cta_t   [MaxSlices-1:0][MaxSlots-1:0] cta_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] joined_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] parked_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] lead_owed_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] lsplit_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] lsplit_parked_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] lsplit_start_w;

  ctx_load_t  [MaxSlices-1:0] load_s;
  slot_vec_t  [MaxSlices-1:0] load_valid_s;
  resolve_t   [MaxSlices-1:0] resolve_s;
  table_err_t [MaxSlices-1:0] table_err_s;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < MaxSlices; s++) begin : g_slice
    for (genvar t = 0; t < MaxSlots; t++) begin : g_slot
      localparam warp_t Warp = warp_id(slice_t'(s), slot_t'(t));

      if (s < NumSlices && t < NumSlots) begin : g_warp
        logic      init;
        logic      kill;
        logic      halt;
        logic      adv;
        logic      adv_own;
        logic      adv_lead;
        split_t    adv_split;
        logic      res_hit;
        slice_t    leader;
        logic      live_any;
        logic      blocked;
        cta_t      cta_q;
        logic      gang_split_q;
        logic      gang_split;
        logic      gang_rejoin;
        logic      lsplit_hit;
        logic      lsplit_check;
        logic      lsplit_rejoin;
        ctx_load_t load;

        assign init = warp_init_i.valid && (warp_init_i.warp == Warp);
        assign kill = kill_i.valid && (kill_i.cta == cta_q);

        always_comb begin
          halt = 1'b0;
          for (int f = 0; f < 2; f++) begin
            if (fault_i[f].valid && fault_i[f].group[s] && (fault_i[f].slot == slot_t'(t)) &&
                (fault_i[f].cta == cta_q)) begin
              halt = 1'b1;
            end
          end
        end

        always_comb begin
          unique case (gang_width_i[Warp])
            GangFour: leader = 2'd0;
            GangTwo:  leader = slice_t'(s & 2);
            default:  leader = slice_t'(s);
          endcase
        end

        // Joined state
        assign joined_w[s][t] = gang_joined_i[Warp] && !gang_split_q && !lsplit_w[s][t];

        // Load-split check and decision
        assign lsplit_check = ord_i.valid && ord_i.group[s] && (ord_i.slot == slot_t'(t)) &&
            ord_i.lane[s].dec.lsplit && (ord_i.lane[s].cta == cta_q);
        assign lsplit_hit = lsplit_i.valid && lsplit_i.group[s] &&
            (lsplit_i.slot == slot_t'(t)) && (lsplit_i.cta == cta_q);

        // Advance, own or the leader's
        //
        // A member whose ganged resolution overtook the leader's advance
        // still follows that advance.
        assign adv_own = adv_i.valid && (adv_i.warp == Warp);
        assign adv_lead = adv_i.valid && (leader != slice_t'(s)) && (adv_i.warp == warp_id(
            leader, slot_t'(t)
        )) && (joined_w[s][t] || lead_owed_w[s][t]);
        assign adv = adv_own || adv_lead;
        assign adv_split = adv_own ? adv_i.split : ctx_split_w[s][t];

        assign res_hit = (res_q[s].slot == slot_t'(t)) && (res_q[s].cta == cta_q);
        // A member that has left still takes the gang split, with no lanes.
        assign gang_split = res_q[s].bra && res_q[s].ganged && res_hit && gang_diverges &&
            gang_joined_i[Warp];

        // Re-join
        //
        // A parked member's own instructions may still wait in decode behind
        // a long-latency source, and the gang's next instruction must not pass
        // them, so the re-join also waits for those entries to drain. A load
        // split re-joins in front of the ordered instruction even with merge
        // disabled, because a shuffle must see the whole gang. Each member's
        // own work must be done first there, so that a fault of the split
        // region still lands while the gang is split.
        always_comb begin
          logic   any_live;
          logic   all_parked;
          logic   all_done;
          slice_t member;
          warp_t  member_warp;
          any_live   = 1'b0;
          all_parked = 1'b1;
          all_done   = 1'b1;
          for (int m = 0; m < MaxSlices; m++) begin
            member = slice_t'(leader + slice_t'(m));
            member_warp = warp_id(member, slot_t'(t));
            if (int'(leader) + m < NumSlices && (gang_width_i[Warp] == GangFour || m < 2) &&
                gang_joined_i[member_warp] && live_w[member][t] != '0) begin
              any_live   = 1'b1;
              all_parked = all_parked && parked_w[member][t] && ibuf_empty_i[member_warp];
              all_done   = all_done && lsplit_parked_w[member][t] && ibuf_empty_i[member_warp] &&
                  !warp_busy_i[member_warp];
            end
          end
          gang_rejoin   = gang_split_q && gang_joined_i[Warp] && any_live && all_parked;
          lsplit_rejoin = lsplit_w[s][t] && gang_joined_i[Warp] && any_live && all_done;
        end

        always_ff @(posedge clk or negedge rst_ni) begin
          if (!rst_ni) begin
            cta_q        <= '0;
            gang_split_q <= 1'b0;
          end else begin
            if (init) begin
              cta_q <= warp_init_i.cta;
            end
            if (init || kill || gang_rejoin || !gang_joined_i[Warp]) begin
              gang_split_q <= 1'b0;
            end else if (gang_split) begin
              gang_split_q <= 1'b1;
            end
          end
        end

        always_comb begin
          load       = load_s[s];
          load.valid = load_valid_s[s][t];
        end

        gsc_diverge_warp u_warp (
            .clk             (clk),
            .rst_ni          (rst_ni),
            .init_i          (init),
            .init_pc_i       (warp_init_i.pc),
            .init_live_i     (warp_init_i.live),
            .init_merge_en_i (warp_init_i.policy.merge_en),
            .kill_i          (kill),
            .halt_i          (halt),
            .halt_done_i     (halt_done_w[s][t]),
            .adv_i           (adv),
            .adv_split_i     (adv_split),
            .adv_pc_i        (adv_i.next_pc),
            .adv_ctrl_i      (adv_i.ctrl),
            .adv_park_i      (adv_i.park),
            .adv_lead_i      (!adv_own),
            .res_i           ((res_q[s].bra || res_q[s].bar || res_q[s].ret) && res_hit),
            .res_ganged_i    (res_q[s].ganged && (leader != slice_t'(s))),
            .exit_i          (res_q[s].ret && res_hit),
            .exit_lanes_i    (res_q[s].active),
            .epoch_i         (epoch_q[cta_q]),
            .load_i          (load),
            .busy_i          (busy_w[s][t]),
            .gang_rejoin_i   (gang_rejoin),
            .lsplit_check_i  (lsplit_check),
            .lsplit_valid_i  (lsplit_hit),
            .lsplit_split_i  (lsplit_i.split),
            .lsplit_rejoin_i (lsplit_rejoin),
            .ctx_valid_o     (ctx_valid_w[s][t]),
            .ctx_split_o     (ctx_split_w[s][t]),
            .ctx_pc_o        (ctx_pc_w[s][t]),
            .ctx_mask_o      (ctx_mask_w[s][t]),
            .ctx_linked_o    (ctx_linked_w[s][t]),
            .ctx_stop_valid_o(ctx_stop_valid_w[s][t]),
            .ctx_stop_pc_o   (ctx_stop_pc_w[s][t]),
            .live_o          (live_w[s][t]),
            .live_any_o      (live_any),
            .running_o       (running_w[s][t]),
            .dead_o          (dead_w[s][t]),
            .drop_o          (drop_w[s][t]),
            .merge_en_o      (merge_en_w[s][t]),
            .halting_o       (halting_w[s][t]),
            .blocked_o       (blocked),
            .gang_parked_o   (parked_w[s][t]),
            .lead_owed_o     (lead_owed_w[s][t]),
            .park_req_o      (park_req_w[s][t]),
            .rejoin_req_o    (rejoin_req_w[s][t]),
            .lsplit_o        (lsplit_w[s][t]),
            .lsplit_parked_o (lsplit_parked_w[s][t]),
            .lsplit_start_o  (lsplit_start_w[s][t])
        );

        assign cta_w[s][t]          = cta_q;
        assign epoch_w[s][t]        = epoch_q[cta_q];
        assign init_w[s][t]         = init;
        assign warp_live_o[Warp]    = live_any;
        assign warp_blocked_o[Warp] = blocked;
        assign event_busy_o[Warp]   = busy_w[s][t] || entry_busy_w[s][t];

        // A joined gang is presented at its leader's warp, even after the
        // leader's own threads have ended, because decode keeps the gang's
        // instructions in the leader's entries.
        logic   lead_here;
        gang_e  lead_width;
        logic   gang_valid;
        logic   gang_found;
        slice_t gang_first;
        gmask_t gang_mask;

        always_comb begin
          lead_here  = 1'b0;
          lead_width = GangOne;
          for (int m = 0; m < NumSlices; m++) begin
            if (s == 0 && joined_w[m][t] && gang_width_i[warp_id(
                    slice_t'(m), slot_t'(t)
                )] == GangFour) begin
              lead_here  = 1'b1;
              lead_width = GangFour;
            end
            if ((s % 2) == 0 && (m == s || m == s + 1) && joined_w[m][t] && gang_width_i[warp_id(
                    slice_t'(m), slot_t'(t)
                )] == GangTwo) begin
              lead_here  = 1'b1;
              lead_width = GangTwo;
            end
          end
        end

        always_comb begin
          gang_valid = 1'b1;
          gang_found = 1'b0;
          gang_first = slice_t'(s);
          gang_mask  = '0;
          for (int m = 0; m < MaxSlices; m++) begin
            if (s + m < NumSlices && (lead_width == GangFour || m < 2) && joined_w[s+m][t]) begin
              gang_mask[Lanes*m+:Lanes] = ctx_mask_w[s+m][t];
              gang_valid = gang_valid && ctx_valid_w[s+m][t];
              if (!gang_found) begin
                gang_found = 1'b1;
                gang_first = slice_t'(s + m);
              end
            end
          end
        end

        always_comb begin
          ctx_o[Warp]            = '0;
          ctx_o[Warp].valid      = ctx_valid_w[s][t] && !gang_hold_i[Warp];
          ctx_o[Warp].split      = ctx_split_w[s][t];
          ctx_o[Warp].pc         = ctx_pc_w[s][t];
          ctx_o[Warp].stop_valid = ctx_stop_valid_w[s][t];
          ctx_o[Warp].stop_pc    = ctx_stop_pc_w[s][t];
          ctx_o[Warp].mask       = gmask_t'(ctx_mask_w[s][t]);
          ctx_o[Warp].width      = GangOne;
          ctx_o[Warp].lsplit     = lsplit_w[s][t];
          if (lead_here) begin
            ctx_o[Warp].valid      = gang_valid && gang_found;
            ctx_o[Warp].split      = ctx_split_w[gang_first][t];
            ctx_o[Warp].pc         = ctx_pc_w[gang_first][t];
            ctx_o[Warp].stop_valid = ctx_stop_valid_w[gang_first][t];
            ctx_o[Warp].stop_pc    = ctx_stop_pc_w[gang_first][t];
            ctx_o[Warp].mask       = gang_mask;
            ctx_o[Warp].width      = lead_width;
            ctx_o[Warp].lsplit     = 1'b0;
          end else if (joined_w[s][t]) begin
            ctx_o[Warp].valid = 1'b0;
          end
        end

`ifndef SYNTHESIS
        assert property (@(posedge clk) disable iff (!rst_ni)
                         (joined_w[s][t] && leader != slice_t'(s) && ctx_valid_w[s][t] &&
                          joined_w[leader][t] && ctx_valid_w[leader][t])
                         |-> (ctx_pc_w[s][t] == ctx_pc_w[leader][t]))
        else $error("gsc_diverge: joined gang members at different PCs");

        assert property (@(posedge clk) disable iff (!rst_ni)
                         (adv_own && !init && !kill && live_w[s][t] != '0 && ctx_valid_w[s][t])
                         |-> (adv_i.split == ctx_split_w[s][t]))
        else $error("gsc_diverge: advance of a split that is not presented");

        // A group presented in its CTA's kill cycle reaches res_q after the
        // kill has cleared the gang entry, so dead warps are left out here.
        // The table drops their resolution.
        assert property (@(posedge clk) disable iff (!rst_ni)
                         (res_q[s].bra && res_q[s].ganged && res_hit && !gang_joined_i[Warp] &&
                          !init && !kill && !dead_w[s][t]) |-> (res_q[s].active == '0))
        else $error("gsc_diverge: ganged branch with lanes of a warp outside a gang");

        assert property (@(posedge clk) disable iff (!rst_ni)
                         (res_q[s].bra && res_hit && !res_q[s].ganged && running_w[s][t])
                         |-> (res_q[s].split == ctx_split_w[s][t]))
        else $error("gsc_diverge: resolution of a split that is not running");

        // Load-split PC checks
        logic lsplit_same_pc;
        logic rejoin_same_pc;
        logic gang_lsplit;

        always_comb begin
          slice_t member;
          lsplit_same_pc = 1'b1;
          rejoin_same_pc = 1'b1;
          member = leader;
          for (int m = 0; m < MaxSlices; m++) begin
            member = slice_t'(leader + slice_t'(m));
            if (int'(leader) + m < NumSlices && (gang_width_i[Warp] == GangFour || m < 2) &&
                gang_joined_i[warp_id(
                    member, slot_t'(t)
                )]) begin
              if (lsplit_start_w[member][t] && ctx_pc_w[member][t] != ctx_pc_w[s][t]) begin
                lsplit_same_pc = 1'b0;
              end
              if (live_w[member][t] != '0 && (ctx_pc_w[member][t] != ctx_pc_w[s][t] ||
                                              !ibuf_empty_i[warp_id(member, slot_t'(t))])) begin
                rejoin_same_pc = 1'b0;
              end
            end
          end
        end

        always_comb begin
          gang_lsplit = 1'b0;
          for (int m = 0; m < MaxSlices; m++) begin
            if (s + m < NumSlices && (lead_width == GangFour || m < 2) && gang_joined_i[warp_id(
                    slice_t'(s + m), slot_t'(t)
                )] && live_w[s+m][t] != '0 && lsplit_w[s+m][t]) begin
              gang_lsplit = 1'b1;
            end
          end
        end

        assert property (@(posedge clk) disable iff (!rst_ni)
                         (lsplit_start_w[s][t] && gang_joined_i[Warp]) |-> lsplit_same_pc)
        else $error("gsc_diverge: gang members leave the load split at different PCs");

        assert property (@(posedge clk) disable iff (!rst_ni)
                         (lsplit_rejoin && lsplit_parked_w[s][t] && !kill) |-> rejoin_same_pc)
        else $error("gsc_diverge: load-split gang re-joins at different PCs or with buffered work");

        assert property (@(posedge clk) disable iff (!rst_ni) !(lsplit_w[s][t] && gang_split_q))
        else $error("gsc_diverge: member both branch-split and load-split");

        assert property (@(posedge clk) disable iff (!rst_ni)
                         (ord_i.valid && ord_i.group[s] && ord_i.slot == slot_t'(t) &&
                          (ord_i.group & (ord_i.group - 1'b1)) != '0 &&
                          ord_i.lane[s].cta == cta_q && live_w[s][t] != '0 && !init && !kill)
                         |-> !lsplit_w[s][t])
        else $error("gsc_diverge: ganged issue while a member runs load-split");

        assert property (@(posedge clk) disable iff (!rst_ni)
                         (lead_here && ctx_o[Warp].valid) |-> !gang_lsplit)
        else $error("gsc_diverge: load-split member presented in a joined gang");
`endif
      end else begin : g_unused
        assign ctx_valid_w[s][t]      = 1'b0;
        assign ctx_split_w[s][t]      = '0;
        assign ctx_pc_w[s][t]         = '0;
        assign ctx_mask_w[s][t]       = '0;
        assign ctx_linked_w[s][t]     = 1'b0;
        assign ctx_stop_valid_w[s][t] = 1'b0;
        assign ctx_stop_pc_w[s][t]    = '0;
        assign live_w[s][t]           = '0;
        assign running_w[s][t]        = 1'b0;
        assign dead_w[s][t]           = 1'b1;
        assign drop_w[s][t]           = 1'b0;
        assign merge_en_w[s][t]       = 1'b0;
        assign epoch_w[s][t]          = 1'b0;
        assign init_w[s][t]           = 1'b0;
        assign park_req_w[s][t]       = 1'b0;
        assign rejoin_req_w[s][t]     = 1'b0;
        assign halting_w[s][t]        = 1'b0;
        assign cta_w[s][t]            = '0;
        assign joined_w[s][t]         = 1'b0;
        assign parked_w[s][t]         = 1'b0;
        assign lead_owed_w[s][t]      = 1'b0;
        assign lsplit_w[s][t]         = 1'b0;
        assign lsplit_parked_w[s][t]  = 1'b0;
        assign lsplit_start_w[s][t]   = 1'b0;
        assign ctx_o[Warp]            = '0;
        assign warp_live_o[Warp]      = 1'b0;
        assign warp_blocked_o[Warp]   = 1'b0;
        assign event_busy_o[Warp]     = 1'b0;
      end
    end

    // Table events of the slice
    if (s < NumSlices) begin : g_table
      // Whether the resolving warp still runs is decided a cycle ahead, to
      // keep the slot multiplexers out of the select stage. A kill or halt in
      // between drops the event in the table.
      logic go_q;

      always_ff @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          go_q <= 1'b0;
        end else begin
          go_q <= (ord_i.lane[s].cta == cta_w[s][ord_i.slot]) && running_w[s][ord_i.slot];
        end
      end

      always_comb begin
        slot_t slot;
        slot = res_q[s].slot;
        resolve_s[s] = '0;
        resolve_s[s].valid = (res_q[s].bra || res_q[s].bar || res_q[s].ret) && go_q;
        resolve_s[s].kind = res_q[s].bra ? EventBranch : (res_q[s].bar ? EventBar : EventExit);
        resolve_s[s].slot = slot;
        resolve_s[s].taken = res_q[s].taken;
        resolve_s[s].lanes = res_q[s].active & live_w[s][slot];
        resolve_s[s].target = res_q[s].target;
        resolve_s[s].fall = res_q[s].fall;
        resolve_s[s].reconv = res_q[s].reconv;
        resolve_s[s].gang_split = res_q[s].bra && res_q[s].ganged && gang_diverges;
        resolve_s[s].epoch = res_q[s].epoch;
      end

      logic [2:0] queue_entries;

      gsc_diverge_table #(
          .NumSlots(NumSlots)
      ) u_table (
          .clk             (clk),
          .rst_ni          (rst_ni),
          .res_i           (resolve_s[s]),
          .res_entry_i     (res_q[s].entry),
          .init_req_i      (init_w[s]),
          .park_req_i      (park_req_w[s]),
          .rejoin_req_i    (rejoin_req_w[s]),
          .drop_i          (drop_w[s]),
          .ctx_split_i     (ctx_split_w[s]),
          .ctx_pc_i        (ctx_pc_w[s]),
          .ctx_mask_i      (ctx_mask_w[s]),
          .ctx_linked_i    (ctx_linked_w[s]),
          .ctx_stop_valid_i(ctx_stop_valid_w[s]),
          .ctx_stop_pc_i   (ctx_stop_pc_w[s]),
          .live_i          (live_w[s]),
          .merge_en_i      (merge_en_w[s]),
          .epoch_i         (epoch_w[s]),
          .dead_i          (dead_w[s]),
          .load_o          (load_s[s]),
          .load_valid_o    (load_valid_s[s]),
          .busy_o          (busy_w[s]),
          .entry_busy_o    (entry_busy_w[s]),
          .credit_o        (event_credit_o[s]),
          .entries_o       (queue_entries),
          .err_o           (table_err_s[s])
      );

      assign event_entries_o[s] = queue_entries + 3'(res_q[s].entry);
    end else begin : g_no_table
      assign event_credit_o[s] = 1'b0;
      assign event_entries_o[s] = '0;
      assign resolve_s[s]   = '0;
      assign load_s[s]      = '0;
      assign load_valid_s[s] = '0;
      assign busy_w[s]      = '0;
      assign entry_busy_w[s] = '0;
      assign table_err_s[s] = '0;
    end
  end

  // Exit and halt reports, one per slice and cycle
  exit_evt_t [MaxSlices-1:0] exit_d;

  for (genvar s = 0; s < MaxSlices; s++) begin : g_exit
    logic  halt_any;
    slot_t halt_slot;

    always_comb begin
      halt_any  = 1'b0;
      halt_slot = '0;
      for (int t = MaxSlots - 1; t >= 0; t--) begin
        if (halting_w[s][t]) begin
          halt_any  = 1'b1;
          halt_slot = slot_t'(t);
        end
      end
    end

    always_comb begin
      exit_d[s] = '0;
      for (int t = 0; t < MaxSlots; t++) begin
        halt_done_w[s][t] = 1'b0;
      end
      if (res_q[s].ret && (res_q[s].cta == cta_w[s][res_q[s].slot]) &&
          (live_w[s][res_q[s].slot] != '0) && !halting_w[s][res_q[s].slot]) begin
        exit_d[s].valid = 1'b1;
        exit_d[s].warp  = warp_id(slice_t'(s), res_q[s].slot);
        exit_d[s].cta   = res_q[s].cta;
        exit_d[s].mask  = res_q[s].active & live_w[s][res_q[s].slot];
      end else if (halt_any) begin
        exit_d[s].valid           = 1'b1;
        exit_d[s].warp            = warp_id(slice_t'(s), halt_slot);
        exit_d[s].cta             = cta_w[s][halt_slot];
        exit_d[s].mask            = live_w[s][halt_slot];
        exit_d[s].halt            = 1'b1;
        halt_done_w[s][halt_slot] = 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        exit_o[s] <= '0;
      end else begin
        exit_o[s] <= exit_d[s];
      end
    end
  end

  // Table ECC records and kills
  //
  // Every slice has its own record output, because a ganged event can find
  // errors in several slices in one cycle.
  err_evt_t [MaxSlices-1:0] err_d;
  logic     [  MaxCtas-1:0] kill_req_d;

  always_comb begin
    err_d      = '0;
    kill_req_d = '0;
    for (int s = 0; s < MaxSlices; s++) begin
      err_d[s].valid        = table_err_s[s].valid;
      err_d[s].irq          = table_err_s[s].uncorrectable;
      err_d[s].rec.cls      = table_err_s[s].uncorrectable ? ErrTableParity : ErrTableCorrected;
      err_d[s].rec.warp     = warp_id(slice_t'(s), table_err_s[s].slot);
      err_d[s].rec.cta      = cta_w[s][table_err_s[s].slot];
      err_d[s].rec.syndrome = table_err_s[s].syndrome;
      err_d[s].rec.pc       = table_err_s[s].pc;
      err_d[s].rec.addr     = addr_t'({table_err_s[s].word, 8'(table_err_s[s].slot)});
      if (table_err_s[s].valid && table_err_s[s].uncorrectable) begin
        kill_req_d[cta_w[s][table_err_s[s].slot]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o      <= '0;
      kill_req_o <= '0;
    end else begin
      err_o      <= err_d;
      kill_req_o <= kill_req_d;
    end
  end

`ifndef SYNTHESIS
  for (genvar s = 0; s < MaxSlices; s++) begin : g_assert
    // An exit presented in the cycle of its CTA's kill resolves on a dead warp.
    assert property (@(posedge clk) disable iff (!rst_ni)
                     (res_q[s].ret && !dead_w[s][res_q[s].slot])
                     |-> ((res_q[s].active & ~live_w[s][res_q[s].slot]) == '0))
    else $error("gsc_diverge: exit of threads that are not live");

    assert property (@(posedge clk) disable iff (!rst_ni)
                     ord_i.valid && ord_i.credit && ord_i.group[s] && s < NumSlices |=> res_q[s].entry)
    else $error("gsc_diverge: member slice %0d of an event group made no entry", s);

    assert property (@(posedge clk) disable iff (!rst_ni)
                     (res_q[s].bra || res_q[s].bar || res_q[s].ret) |-> res_q[s].entry)
    else $error("gsc_diverge: resolution in slice %0d without an event credit", s);
  end
`endif

endmodule
