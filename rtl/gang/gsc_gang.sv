// Gang manager, with the gang table and the ordered-path group arbiter. A gang
// forms from the warp_init broadcasts of its members and joins once every member
// named in the broadcast has arrived, so fetch never starts a gang with members
// missing. A member whose threads have all ended leaves the gang, and a parity
// error in an owned entry kills its CTA.
module gsc_gang
  import gsc_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg
) (
    input  logic                       clk,
    /* verilator lint_off SYNCASYNCNET */  // the synchronous use is the assertions' disable
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    /* verilator lint_off UNUSEDSIGNAL */  // only the placement fields matter here
    input  warp_init_t                 warp_init_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  kill_t                      kill_i,
    input  cta_vec_t                   cta_dead_i,
    input  ord_req_t   [MaxSlices-1:0] ord_req_i,
    input  logic                       lsu_ready_i,
    input  logic       [MaxSlices-1:0] event_credit_i,
    output ord_gnt_t                   ord_gnt_o,
    /* verilator lint_off UNUSEDSIGNAL */  // branch splits are resolved in gsc_diverge
    input  ord_group_t                 ord_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output err_evt_t                   err_o,
    output logic       [  MaxCtas-1:0] kill_req_o,
    // Divergence unit
    input  warp_vec_t                  warp_live_i,
    /* verilator lint_off UNUSEDSIGNAL */  // branch splits are resolved in gsc_diverge
    input  br_res_t    [MaxSlices-1:0] br_res_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output warp_vec_t                  gang_joined_o,
    output warp_vec_t                  gang_hold_o,
    output gang_e      [ MaxWarps-1:0] gang_width_o
);

  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned NumSlots = Cfg.warps_per_slice;
  localparam int unsigned NumPairs = MaxSlices / 2;

  // Gang table, one entry per slot and slice pair (a gang of four uses pair 0)
  typedef struct packed {
    logic   valid;
    logic   forming;
    logic   joined;
    gang_e  width;
    smask_t expected;
    smask_t members;
    smask_t seen;
    logic   parity;
  } gang_entry_t;

  // The owning CTA sits beside the entry, outside its parity, so that a
  // parity error in any bit of the entry still kills the right CTA. An entry
  // reports once and then waits for the kill.
  typedef struct packed {
    logic valid;
    logic reported;
    cta_t cta;
  } gang_owner_t;

  // Parity seal
  function automatic gang_entry_t seal_gang(gang_entry_t entry);
    gang_entry_t sealed;
    sealed = entry;
    sealed.parity = 1'b0;
    sealed.parity = ^sealed;
    return sealed;
  endfunction

  // Slices of a gang
  function automatic smask_t gang_slices(gang_e width, int unsigned pair);
    if (width == GangFour) return 4'b1111;
    return (pair == 0) ? 4'b0011 : 4'b1100;
  endfunction

  // Table state
  gang_entry_t [NumPairs-1:0][MaxSlots-1:0] gang_q;
  gang_entry_t [NumPairs-1:0][MaxSlots-1:0] gang_d;
  gang_owner_t [NumPairs-1:0][MaxSlots-1:0] owner_q;
  gang_owner_t [NumPairs-1:0][MaxSlots-1:0] owner_d;
  logic        [NumPairs-1:0][MaxSlots-1:0] parity_err;

  // Incoming member
  slice_t                                   init_slice;
  slot_t                                    init_slot;
  logic                                     init_gang;
  logic                                     init_pair;

  assign init_slice = warp_init_i.warp[6:5];
  assign init_slot  = warp_init_i.warp[4:0];
  assign init_gang  = warp_init_i.valid && (warp_init_i.gang != GangOne);
  assign init_pair  = (warp_init_i.gang == GangFour) ? 1'b0 : init_slice[1];

  for (genvar p = 0; p < NumPairs; p++) begin : g_pair
    for (genvar t = 0; t < MaxSlots; t++) begin : g_slot
      // The entry's state flop, under a fixed name for testbench forces
      gang_entry_t entry_q;
      logic init_here;
      smask_t members_next;
      smask_t live_members;

      assign init_here = init_gang && (init_pair == 1'(p)) && (init_slot == slot_t'(t));

      // Live members
      always_comb begin
        for (int s = 0; s < MaxSlices; s++) begin
          live_members[s] = warp_live_i[warp_id(slice_t'(s), slot_t'(t))];
        end
      end

      always_comb begin
        gang_d[p][t]  = gang_q[p][t];
        owner_d[p][t] = owner_q[p][t];
        members_next  = gang_q[p][t].members;

        // Liveness can trail the init broadcast, so only a member once seen
        // live can leave
        if (gang_q[p][t].valid) begin
          gang_d[p][t].seen = gang_q[p][t].seen | (members_next & live_members);
          members_next = members_next & ~(gang_q[p][t].seen & ~live_members);
        end

        // New gang
        if (init_here) begin
          if (!gang_q[p][t].valid || !gang_q[p][t].forming ||
              owner_q[p][t].cta != warp_init_i.cta) begin
            gang_d[p][t]          = '0;
            gang_d[p][t].valid    = 1'b1;
            gang_d[p][t].forming  = 1'b1;
            gang_d[p][t].width    = warp_init_i.gang;
            gang_d[p][t].expected = warp_init_i.members & gang_slices(warp_init_i.gang, p);
            owner_d[p][t]         = '{valid: 1'b1, reported: 1'b0, cta: warp_init_i.cta};
            members_next          = '0;
          end
          members_next[init_slice] = 1'b1;
        end
        gang_d[p][t].members = members_next;
        if (parity_err[p][t]) owner_d[p][t].reported = 1'b1;

        // Join once all are in
        if (gang_d[p][t].forming && (gang_d[p][t].expected & ~members_next) == '0) begin
          gang_d[p][t].forming = 1'b0;
          gang_d[p][t].joined  = 1'b1;
        end

        // A member initialized in its own CTA's kill cycle must not leave a
        // forming entry behind, or a later gang of that CTA number would join it.
        if ((gang_d[p][t].members == '0 && !init_here) ||
            (kill_i.valid && owner_q[p][t].valid && owner_q[p][t].cta == kill_i.cta) ||
            (init_here && kill_i.valid && warp_init_i.cta == kill_i.cta)) begin
          gang_d[p][t]  = '0;
          owner_d[p][t] = '0;
        end

        gang_d[p][t] = seal_gang(gang_d[p][t]);
      end

      // Parity check, valid bit included
      assign parity_err[p][t] = owner_q[p][t].valid && !owner_q[p][t].reported && (^entry_q);

      // Table registers
      always_ff @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) begin
          entry_q <= '0;
          owner_q[p][t] <= '0;
        end else begin
          entry_q <= gang_d[p][t];
          owner_q[p][t] <= owner_d[p][t];
        end
      end

      assign gang_q[p][t] = entry_q;
    end
  end

  // Per-warp view for gsc_diverge
  for (genvar s = 0; s < MaxSlices; s++) begin : g_view_slice
    for (genvar t = 0; t < MaxSlots; t++) begin : g_view_slot
      localparam warp_t Warp = warp_id(slice_t'(s), slot_t'(t));
      if (s < NumSlices && t < NumSlots) begin : g_used
        /* verilator lint_off UNUSEDSIGNAL */  // only the state fields are read here
        gang_entry_t pair_entry;
        gang_entry_t quad_entry;
        /* verilator lint_on UNUSEDSIGNAL */
        logic        in_pair;
        logic        in_quad;

        assign pair_entry = gang_q[s/2][t];
        assign quad_entry = gang_q[0][t];
        assign in_pair = pair_entry.valid && (pair_entry.width == GangTwo) && pair_entry.members[s];
        assign in_quad = quad_entry.valid && (quad_entry.width == GangFour) &&
            quad_entry.members[s];

        assign gang_joined_o[Warp] = (in_pair && pair_entry.joined) ||
            (in_quad && quad_entry.joined);
        assign gang_hold_o[Warp] = (in_pair && pair_entry.forming) ||
            (in_quad && quad_entry.forming);
        assign gang_width_o[Warp] = !gang_joined_o[Warp] ? GangOne : in_quad ? GangFour : GangTwo;
      end else begin : g_unused
        assign gang_joined_o[Warp] = 1'b0;
        assign gang_hold_o[Warp]   = 1'b0;
        assign gang_width_o[Warp]  = GangOne;
      end
    end
  end

  // Parity error report
  err_evt_t               err_d;
  logic     [MaxCtas-1:0] kill_req_d;

  always_comb begin
    err_d      = '0;
    kill_req_d = '0;
    for (int p = NumPairs - 1; p >= 0; p--) begin
      for (int t = MaxSlots - 1; t >= 0; t--) begin
        if (parity_err[p][t]) begin
          err_d.valid                   = 1'b1;
          err_d.irq                     = 1'b1;
          err_d.rec.cls                 = ErrTableParity;
          err_d.rec.warp                = warp_id(slice_t'(2 * p), slot_t'(t));
          err_d.rec.cta                 = owner_q[p][t].cta;
          err_d.rec.addr                = addr_t'({p[0], 5'(t)});
          kill_req_d[owner_q[p][t].cta] = 1'b1;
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

  // CTA of every warp slot
  cta_t [MaxWarps-1:0] warp_cta;
  warp_vec_t warp_dead;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) warp_cta <= '0;
    else if (warp_init_i.valid) warp_cta[warp_init_i.warp] <= warp_init_i.cta;
  end

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) warp_dead[w] = cta_dead_i[warp_cta[w]];
  end

  // Ordered-path arbiter
  gsc_gang_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk        (clk),
      .rst_ni     (rst_ni),
      .dead_i     (warp_dead),
      .ord_req_i  (ord_req_i),
      .lsu_ready_i(lsu_ready_i),
      .credit_i   (event_credit_i),
      .ord_gnt_o  (ord_gnt_o)
  );

`ifndef SYNTHESIS
  // Gang placement
  assert property (@(posedge clk) disable iff (!rst_ni)
                   init_gang |-> (init_pair == 1'b0 || NumSlices > 2))
  else $error("gsc_gang: gang placed in slices that are not built");
`endif

endmodule
