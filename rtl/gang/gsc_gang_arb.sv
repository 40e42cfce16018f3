// Ordered-path group arbiter. Every slot has a candidate for each slice set
// a group can take (each slice alone, the two pairs and all four), and one
// group is granted per cycle in round-robin order. Branch, barrier and exit
// groups take an event credit of every member slice until the divergence
// unit returns it, and a ganged group that keeps missing credits claims them.
module gsc_gang_arb
  import gsc_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg
) (
    input  logic                      clk,
    /* verilator lint_off SYNCASYNCNET */  // the synchronous use is the assertions' disable
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  warp_vec_t                 dead_i,
    input  ord_req_t  [MaxSlices-1:0] ord_req_i,
    input  logic                      lsu_ready_i,
    input  logic      [MaxSlices-1:0] credit_i,
    output ord_gnt_t                  ord_gnt_o
);

  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned NumSlots = Cfg.warps_per_slice;
  localparam int unsigned NumSets = 7;
  localparam int unsigned NumCand = MaxSlots * NumSets;
  localparam int unsigned CandBits = $clog2(NumCand);
  localparam int unsigned CandSpan = 1 << CandBits;
  localparam smask_t [NumSets-1:0] SliceSets = {
    4'b1111, 4'b1100, 4'b0011, 4'b1000, 4'b0100, 4'b0010, 4'b0001
  };
  // Ganged sets claim credits
  localparam int unsigned FirstGangSet = 4;
  localparam int unsigned GangSets = NumSets - FirstGangSet;
  localparam int unsigned EventCredits = 4;
  localparam int unsigned ClaimLimit = 16;

  typedef logic [2:0] credit_t;
  typedef logic [4:0] claim_wait_t;

  // Credit and claim state
  credit_t [MaxSlices-1:0] event_credit_q;
  credit_t [MaxSlices-1:0] event_credit_d;

  logic                    credit_claim_q;
  logic    [ CandBits-1:0] claim_cand_q;
  smask_t                  claim_slices_q;
  smask_t                  claim_slices;
  claim_wait_t [MaxSlots-1:0][GangSets-1:0] claim_wait_q;

  // Candidate vectors
  logic [NumCand-1:0] open;
  logic [NumCand-1:0] needs_lsu;
  logic [NumCand-1:0] takes_credit;
  logic [NumCand-1:0] credit_ok;
  logic [NumCand-1:0] dead;
  logic [NumCand-1:0] eligible;
  logic [NumCand-1:0] grant;
  logic               grant_any;

  assign claim_slices = credit_claim_q ? claim_slices_q : '0;

  // Candidate conditions
  always_comb begin
    for (int t = 0; t < MaxSlots; t++) begin
      for (int c = 0; c < NumSets; c++) begin
        logic [CandBits-1:0] cand;
        cand = CandBits'(t * NumSets + c);
        open[cand] = (t < NumSlots);
        needs_lsu[cand] = 1'b0;
        dead[cand] = 1'b0;
        takes_credit[cand] = 1'b0;
        credit_ok[cand] = 1'b1;
        for (int s = 0; s < MaxSlices; s++) begin
          if (SliceSets[c][s]) begin
            if (s >= NumSlices || !ord_req_i[s].ready[t] || ord_req_i[s].group[t] != SliceSets[c]) begin
              open[cand] = 1'b0;
            end
            if (s < NumSlices && dead_i[warp_id(slice_t'(s), slot_t'(t))]) dead[cand] = 1'b1;
            if (ord_req_i[s].lsu[t]) needs_lsu[cand] = 1'b1;
            if (ord_req_i[s].credit[t]) takes_credit[cand] = 1'b1;
          end
        end
        if (dead[cand] || (needs_lsu[cand] && !lsu_ready_i)) open[cand] = 1'b0;
        if (ord_gnt_o.valid && ord_gnt_o.slot == slot_t'(t) &&
            (ord_gnt_o.group & SliceSets[c]) != '0) begin
          open[cand] = 1'b0;
        end

        // A claimed slice keeps its last credit for the claimant
        for (int s = 0; s < MaxSlices; s++) begin
          if (SliceSets[c][s]) begin
            if (event_credit_q[s] == '0) credit_ok[cand] = 1'b0;
            if (claim_slices[s] && claim_cand_q != cand &&
                event_credit_q[s] == credit_t'(1)) begin
              credit_ok[cand] = 1'b0;
            end
          end
        end
        eligible[cand] = open[cand] && (!takes_credit[cand] || credit_ok[cand]);
      end
    end
  end

  // Round-robin grant
  gsc_rr_arb #(
      .N(NumCand)
  ) u_rr (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .req_i    (eligible),
      .advance_i(1'b1),
      .gnt_o    (grant),
      .valid_o  (grant_any)
  );

  // Grant to slot and set
  slot_t  grant_slot;
  smask_t grant_group;
  logic   grant_credit;
  logic   grant_lsu;

  always_comb begin
    grant_slot   = '0;
    grant_group  = '0;
    grant_credit = 1'b0;
    grant_lsu    = 1'b0;
    for (int t = 0; t < MaxSlots; t++) begin
      for (int c = 0; c < NumSets; c++) begin
        if (grant[t*NumSets+c]) begin
          grant_slot   = grant_slot | slot_t'(t);
          grant_group  = grant_group | SliceSets[c];
          grant_credit = grant_credit | takes_credit[t*NumSets+c];
          grant_lsu    = grant_lsu | needs_lsu[t*NumSets+c];
        end
      end
    end
  end

  // Grant register
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_gnt_o <= '0;
    end else begin
      ord_gnt_o.valid  <= grant_any;
      ord_gnt_o.credit <= grant_any && grant_credit;
      ord_gnt_o.slot   <= grant_slot;
      ord_gnt_o.group  <= grant_group;
    end
  end

  // Event credits
  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      event_credit_d[s] = event_credit_q[s] + credit_t'(credit_i[s] && s < NumSlices) -
          credit_t'(grant_any && grant_credit && grant_group[s]);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < MaxSlices; s++) event_credit_q[s] <= credit_t'(EventCredits);
    end else begin
      event_credit_q <= event_credit_d;
    end
  end

  // Credit claim
  logic [NumCand-1:0] at_limit;
  logic [CandBits-1:0] first_at_limit;
  smask_t first_slices;
  logic claim_take;
  logic claim_end;

  // The claimant index spans a power of two, so its reads stay in range
  logic [CandSpan-1:0] grant_span;
  logic [CandSpan-1:0] dead_span;

  assign grant_span = CandSpan'(grant);
  assign dead_span  = CandSpan'(dead);

  // A ganged candidate counts the cycles in which it lacked only credits, and
  // the lowest one at the limit claims
  always_comb begin
    at_limit = '0;
    for (int t = 0; t < MaxSlots; t++) begin
      for (int k = 0; k < GangSets; k++) begin
        logic [CandBits-1:0] cand;
        cand = CandBits'(t * NumSets + FirstGangSet + k);
        at_limit[cand] = open[cand] && takes_credit[cand] &&
            claim_wait_q[t][k] == claim_wait_t'(ClaimLimit);
      end
    end
    first_at_limit = '0;
    first_slices = '0;
    for (int cand = NumCand - 1; cand >= 0; cand--) begin
      if (at_limit[cand]) begin
        first_at_limit = CandBits'(cand);
        first_slices = SliceSets[cand%NumSets];
      end
    end
    claim_take = !credit_claim_q && at_limit != '0;
    claim_end  = credit_claim_q && (grant_span[claim_cand_q] || dead_span[claim_cand_q]);
  end

  // Wait counters and claim
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_wait_q   <= '0;
      credit_claim_q <= 1'b0;
      claim_cand_q   <= '0;
      claim_slices_q <= '0;
    end else begin
      for (int t = 0; t < MaxSlots; t++) begin
        for (int k = 0; k < GangSets; k++) begin
          logic [CandBits-1:0] cand;
          cand = CandBits'(t * NumSets + FirstGangSet + k);
          if (grant[cand] || dead[cand]) begin
            claim_wait_q[t][k] <= '0;
          end else if (open[cand] && takes_credit[cand] && !credit_ok[cand] &&
                       claim_wait_q[t][k] != claim_wait_t'(ClaimLimit)) begin
            claim_wait_q[t][k] <= claim_wait_q[t][k] + 1'b1;
          end
        end
      end
      if (claim_take) begin
        credit_claim_q <= 1'b1;
        claim_cand_q   <= first_at_limit;
        claim_slices_q <= first_slices;
      end else if (claim_end) begin
        credit_claim_q <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Grant checks
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(grant))
  else $error("gsc_gang_arb: two groups granted in one cycle");

  assert property (@(posedge clk) disable iff (!rst_ni) grant_any && grant_lsu |-> lsu_ready_i)
  else $error("gsc_gang_arb: LSU-path group granted while the LSU is not ready");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   credit_claim_q |-> $countones(claim_slices_q) > 1)
  else $error("gsc_gang_arb: credit claim by a lone candidate");

  // Credit checks
  for (genvar s = 0; s < MaxSlices; s++) begin : g_credit_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     event_credit_q[s] <= credit_t'(EventCredits))
    else $error("gsc_gang_arb: slice %0d holds more than its event credits", s);
    assert property (@(posedge clk) disable iff (!rst_ni)
                     grant_any && grant_credit && grant_group[s] |-> event_credit_q[s] != '0)
    else $error("gsc_gang_arb: event group granted in slice %0d without a credit", s);
    assert property (@(posedge clk) disable iff (!rst_ni)
                     !(event_credit_q[s] == credit_t'(EventCredits) && credit_i[s]))
    else $error("gsc_gang_arb: slice %0d returned a credit it never gave", s);
  end
`endif

endmodule
