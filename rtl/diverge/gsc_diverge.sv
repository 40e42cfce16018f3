// Divergence unit: split and merge tables for every narrow warp.
//
// Each narrow warp owns one gsc_diverge_warp with its tables and its presented
// fetch context. Branch, barrier and exit groups from the ordered path are
// registered once per slice and then resolved in the member warps. Exits and
// halts go to gsc_cta per slice, an exit of the ordered path ahead of a
// pending halt report.
module gsc_diverge
  import gsc_pkg::*;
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
    output err_evt_t                   err_o,
    output logic       [  MaxCtas-1:0] kill_req_o,
    // gsc_gang
    input  warp_vec_t                  gang_joined_i,
    input  warp_vec_t                  gang_hold_i,
    input  gang_e      [ MaxWarps-1:0] gang_width_i,
    output br_res_t    [MaxSlices-1:0] br_res_o
);

  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned NumSlots = Cfg.warps_per_slice;

  // Ordered-path resolution, one stage per slice
  typedef struct packed {
    logic   bra;
    logic   bar;
    logic   ret;
    slot_t  slot;
    split_t split;
    cta_t   cta;
    lmask_t active;
    lmask_t taken;
    pc_t    target;
    pc_t    fall;
    pc_t    reconv;
  } res_t;

  res_t [MaxSlices-1:0] res_q;
  res_t [MaxSlices-1:0] res_d;

  for (genvar s = 0; s < MaxSlices; s++) begin : g_res
    /* verilator lint_off UNUSEDSIGNAL */  // store data and operand fields go to the LSU only
    ord_lane_t lane;
    /* verilator lint_on UNUSEDSIGNAL */
    cond_e     cond;
    lmask_t    holds;
    logic      member;

    assign lane   = ord_i.lane[s];
    assign cond   = cond_e'(lane.dec.rb[5:4]);
    assign member = ord_i.valid && ord_i.group[s];

    always_comb begin
      for (int l = 0; l < Lanes; l++) begin
        unique case (cond)
          CondAlways:  holds[l] = 1'b1;
          CondNonzero: holds[l] = (lane.a[l] != '0);
          CondZero:    holds[l] = (lane.a[l] == '0);
          default:     holds[l] = 1'b0;
        endcase
      end
      res_d[s].bra    = member && (lane.dec.op == OpBra);
      res_d[s].bar    = member && (lane.dec.op == OpBar);
      res_d[s].ret    = member && (lane.dec.op == OpExit);
      res_d[s].slot   = ord_i.slot;
      res_d[s].split  = lane.split;
      res_d[s].cta    = lane.cta;
      res_d[s].active = lane.mask;
      res_d[s].taken  = lane.mask & holds;
      res_d[s].target = lane.pc + {{13{lane.dec.imm[31]}}, lane.dec.imm[31:16], 3'b000};
      res_d[s].reconv = lane.pc + {{13{lane.dec.imm[15]}}, lane.dec.imm[15:0], 3'b000};
      res_d[s].fall   = lane.pc + 32'd8;
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        res_q[s] <= '0;
      end else begin
        res_q[s] <= res_d[s];
      end
    end

    assign br_res_o[s] = '{
            valid: res_q[s].bra,
            warp: warp_id(slice_t'(s), res_q[s].slot),
            split: res_q[s].split,
            active: res_q[s].active,
            taken: res_q[s].taken,
            target: res_q[s].target,
            fallthrough: res_q[s].fall,
            reconv: res_q[s].reconv
        };
  end

  // Per-warp state, left unread in the upper slices of a reduced build
  /* verilator lint_off UNUSEDSIGNAL */
  logic   [MaxSlices-1:0][MaxSlots-1:0] ctx_valid_w;
  split_t [MaxSlices-1:0][MaxSlots-1:0] ctx_split_w;
  pc_t    [MaxSlices-1:0][MaxSlots-1:0] ctx_pc_w;
  lmask_t [MaxSlices-1:0][MaxSlots-1:0] ctx_mask_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] ctx_stop_valid_w;
  pc_t    [MaxSlices-1:0][MaxSlots-1:0] ctx_stop_pc_w;
  lmask_t [MaxSlices-1:0][MaxSlots-1:0] live_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] halting_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] halt_done_w;
  logic   [MaxSlices-1:0][MaxSlots-1:0] parity_err_w;
  cta_t   [MaxSlices-1:0][MaxSlots-1:0] cta_w;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar s = 0; s < MaxSlices; s++) begin : g_slice
    for (genvar t = 0; t < MaxSlots; t++) begin : g_slot
      localparam warp_t Warp = warp_id(slice_t'(s), slot_t'(t));

      if (s < NumSlices && t < NumSlots) begin : g_warp
        logic   init;
        logic   kill;
        logic   halt;
        logic   adv;
        split_t adv_split;
        logic   res_hit;
        logic   release_hit;
        slice_t leader;
        logic   live_any;
        logic   blocked;
        cta_t   cta_q;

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

        // A joined member follows its leader's advance
        always_comb begin
          unique case (gang_width_i[Warp])
            GangFour: leader = 2'd0;
            GangTwo:  leader = slice_t'(s & 2);
            default:  leader = slice_t'(s);
          endcase
        end

        assign adv = adv_i.valid && ((adv_i.warp == Warp) ||
            (gang_joined_i[Warp] && (adv_i.warp == warp_id(
            leader, slot_t'(t)
        ))));
        assign adv_split = (adv_i.warp == Warp) ? adv_i.split : ctx_split_w[s][t];

        assign res_hit = (res_q[s].slot == slot_t'(t)) && (res_q[s].cta == cta_q);
        assign release_hit = bar_release_i.valid && (bar_release_i.cta == cta_q);

        always_ff @(posedge clk or negedge rst_ni) begin
          if (!rst_ni) begin
            cta_q <= '0;
          end else if (init) begin
            cta_q <= warp_init_i.cta;
          end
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
            .bra_i           (res_q[s].bra && res_hit),
            .bar_i           (res_q[s].bar && res_hit),
            .exit_i          (res_q[s].ret && res_hit),
            .res_split_i     (res_q[s].split),
            .res_active_i    (res_q[s].active),
            .res_taken_i     (res_q[s].taken),
            .res_target_i    (res_q[s].target),
            .res_fall_i      (res_q[s].fall),
            .res_reconv_i    (res_q[s].reconv),
            .bar_release_i   (release_hit),
            .ctx_valid_o     (ctx_valid_w[s][t]),
            .ctx_split_o     (ctx_split_w[s][t]),
            .ctx_pc_o        (ctx_pc_w[s][t]),
            .ctx_mask_o      (ctx_mask_w[s][t]),
            .ctx_stop_valid_o(ctx_stop_valid_w[s][t]),
            .ctx_stop_pc_o   (ctx_stop_pc_w[s][t]),
            .live_o          (live_w[s][t]),
            .live_any_o      (live_any),
            .halting_o       (halting_w[s][t]),
            .blocked_o       (blocked),
            .parity_err_o    (parity_err_w[s][t])
        );

        assign cta_w[s][t]          = cta_q;
        assign warp_live_o[Warp]    = live_any;
        assign warp_blocked_o[Warp] = blocked;

        // Fetch context: a joined gang shows at its leader only
        gmask_t gang_mask;
        slice_t member;

        always_comb begin
          gang_mask = '0;
          member = leader;
          for (int m = 0; m < MaxSlices; m++) begin
            member = slice_t'(leader + slice_t'(m));
            if (int'(leader) + m < MaxSlices && gang_joined_i[warp_id(member, slot_t'(t))]) begin
              gang_mask[Lanes*m+:Lanes] = ctx_mask_w[member][t];
            end
          end
          if (gang_width_i[Warp] == GangTwo) begin
            gang_mask[MaxGangLanes-1:2*Lanes] = '0;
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
          if (gang_joined_i[Warp]) begin
            ctx_o[Warp].mask  = gang_mask;
            ctx_o[Warp].width = gang_width_i[Warp];
            if (leader != slice_t'(s)) begin
              ctx_o[Warp].valid = 1'b0;
            end
          end
        end

`ifndef SYNTHESIS
        assert property (@(posedge clk) disable iff (!rst_ni)
                         (gang_joined_i[Warp] && leader != slice_t'(s) && ctx_valid_w[s][t] &&
                          gang_joined_i[warp_id(
            leader, slot_t'(t)
        )]) |-> (ctx_pc_w[s][t] == ctx_pc_w[leader][t]))
        else $error("gsc_diverge: joined gang members at different PCs");

        assert property (@(posedge clk) disable iff (!rst_ni)
                         (adv_i.valid && adv_i.warp == Warp && !init && !kill)
                         |-> (ctx_valid_w[s][t] && adv_i.split == ctx_split_w[s][t]))
        else $error("gsc_diverge: advance of a split that is not presented");
`endif
      end else begin : g_unused
        assign ctx_valid_w[s][t]      = 1'b0;
        assign ctx_split_w[s][t]      = '0;
        assign ctx_pc_w[s][t]         = '0;
        assign ctx_mask_w[s][t]       = '0;
        assign ctx_stop_valid_w[s][t] = 1'b0;
        assign ctx_stop_pc_w[s][t]    = '0;
        assign live_w[s][t]           = '0;
        assign halting_w[s][t]        = 1'b0;
        assign parity_err_w[s][t]     = 1'b0;
        assign cta_w[s][t]            = '0;
        assign ctx_o[Warp]            = '0;
        assign warp_live_o[Warp]      = 1'b0;
        assign warp_blocked_o[Warp]   = 1'b0;
      end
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

  // Table parity: record the first warp, kill every CTA that saw one
  err_evt_t               err_d;
  logic     [MaxCtas-1:0] kill_req_d;

  always_comb begin
    err_d      = '0;
    kill_req_d = '0;
    for (int s = MaxSlices - 1; s >= 0; s--) begin
      for (int t = MaxSlots - 1; t >= 0; t--) begin
        if (parity_err_w[s][t]) begin
          err_d.valid             = 1'b1;
          err_d.irq               = 1'b1;
          err_d.rec.cls           = ErrTableParity;
          err_d.rec.warp          = warp_id(slice_t'(s), slot_t'(t));
          err_d.rec.cta           = cta_w[s][t];
          err_d.rec.pc            = ctx_pc_w[s][t];
          kill_req_d[cta_w[s][t]] = 1'b1;
        end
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
    assert property (@(posedge clk) disable iff (!rst_ni)
                     res_q[s].ret |-> ((res_q[s].active & ~live_w[s][res_q[s].slot]) == '0))
    else $error("gsc_diverge: exit of threads that are not live");
  end
`endif

endmodule
