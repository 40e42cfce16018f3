// Ordered-path resolution of the divergence unit, one register stage per
// slice. Each member slice of a branch, barrier or exit group gets its
// condition lanes, targets and barrier epoch here, and a ganged branch whose
// members go both ways raises the gang split for every slice.
module gsc_diverge_resolve
  import gsc_pkg::*;
  import gsc_diverge_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    input  ord_group_t                 ord_i,
    input  kill_t                      bar_release_i,
    output ord_res_t   [MaxSlices-1:0] res_o,
    output cta_vec_t                   epoch_o,
    output logic                       gang_diverges_o,
    output br_res_t    [MaxSlices-1:0] br_res_o
);

  localparam int unsigned NumSlices = Cfg.num_slices;

  ord_res_t [MaxSlices-1:0] res_q;
  ord_res_t [MaxSlices-1:0] res_d;

  // Barrier epoch of each CTA, flipped by every release
  cta_vec_t epoch_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else if (bar_release_i.valid) begin
      epoch_q[bar_release_i.cta] <= !epoch_q[bar_release_i.cta];
    end
  end

  for (genvar s = 0; s < MaxSlices; s++) begin : g_res
    /* verilator lint_off UNUSEDSIGNAL */  // store data and operand fields go to the LSU only
    ord_lane_t lane;
    /* verilator lint_on UNUSEDSIGNAL */
    cond_e     cond;
    lmask_t    holds;
    logic      member;

    assign lane   = ord_i.lane[s];
    assign cond   = cond_e'(lane.dec.rb[5:4]);
    assign member = ord_i.valid && ord_i.group[s] && lane.valid;

    always_comb begin
      for (int l = 0; l < Lanes; l++) begin
        unique case (cond)
          CondAlways:  holds[l] = 1'b1;
          CondNonzero: holds[l] = (lane.a[l] != '0);
          CondZero:    holds[l] = (lane.a[l] == '0);
          default:     holds[l] = 1'b0;
        endcase
      end
      res_d[s].entry  = ord_i.valid && ord_i.credit && ord_i.group[s] && s < NumSlices;
      res_d[s].bra    = member && (lane.dec.op == OpBra);
      res_d[s].bar    = member && (lane.dec.op == OpBar);
      res_d[s].ret    = member && (lane.dec.op == OpExit);
      res_d[s].ganged = (ord_i.group & (ord_i.group - 1'b1)) != '0;
      res_d[s].slot   = ord_i.slot;
      res_d[s].split  = lane.split;
      res_d[s].cta    = lane.cta;
      res_d[s].active = lane.mask;
      res_d[s].taken  = lane.mask & holds;
      res_d[s].target = lane.pc + {{13{lane.dec.imm[31]}}, lane.dec.imm[31:16], 3'b000};
      res_d[s].reconv = lane.pc + {{13{lane.dec.imm[15]}}, lane.dec.imm[15:0], 3'b000};
      res_d[s].fall   = lane.pc + 32'd8;
      res_d[s].epoch  = epoch_q[lane.cta];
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

  // Gang divergence
  //
  // Only one group resolves per cycle, so one flag serves every slice.
  logic gang_any_taken;
  logic gang_any_fall;
  logic gang_diverges;

  always_comb begin
    gang_any_taken = 1'b0;
    gang_any_fall  = 1'b0;
    for (int s = 0; s < MaxSlices; s++) begin
      if (res_q[s].bra && res_q[s].ganged) begin
        gang_any_taken = gang_any_taken || (res_q[s].taken != '0);
        gang_any_fall  = gang_any_fall || ((res_q[s].active & ~res_q[s].taken) != '0);
      end
    end
  end

  assign gang_diverges = gang_any_taken && gang_any_fall;

  assign res_o = res_q;
  assign epoch_o = epoch_q;
  assign gang_diverges_o = gang_diverges;

endmodule
