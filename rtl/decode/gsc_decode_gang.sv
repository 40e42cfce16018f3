// Gang issue arbitration over disjoint slice sets. A gang of four takes every
// slice and a pair takes slices 0 and 1 or 2 and 3, so one gang of four or up
// to two pairs issue in a cycle. When both kinds wait they take turns, and a
// starved gang goes first unless a lone warp of a member slice starves. The
// slices' take comes late, so the round robins pick among all ready gangs and
// the take only decides which grants load.
module gsc_decode_gang (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset as their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  logic           [ gsc_pkg::MaxSlots-1:0]                        four_ready_i,
    input  logic           [                   1:0][gsc_pkg::MaxSlots-1:0] pair_ready_i,
    input  logic           [gsc_pkg::MaxSlices-1:0]                        can_take_i,
    input  logic           [gsc_pkg::MaxSlices-1:0]                        starve_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the leader slices 0 and 2 count gang waits
    input  logic           [gsc_pkg::MaxSlices-1:0][gsc_pkg::MaxSlots-1:0] gang_starve_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [gsc_pkg::MaxSlices-1:0]                        load_o,
    output logic           [ gsc_pkg::MaxSlots-1:0]                        four_load_o,
    output logic           [                   1:0][gsc_pkg::MaxSlots-1:0] pair_load_o,
    output gsc_pkg::slot_t [gsc_pkg::MaxSlices-1:0]                        slot_o,
    output gsc_pkg::warp_t [gsc_pkg::MaxSlices-1:0]                        leader_o,
    output logic                                                           take_four_o,
    output gsc_pkg::slot_t                                                 four_slot_o,
    output gsc_pkg::slot_t [                   1:0]                        pair_slot_o
);

  import gsc_pkg::*;

  typedef logic [MaxSlots-1:0] slot_vec_t;

  slot_vec_t four_ok;
  slot_vec_t four_urgent;
  slot_vec_t four_request;
  slot_vec_t four_grant;
  slot_vec_t pair_ok[2];
  slot_vec_t pair_urgent[2];
  slot_vec_t pair_request[2];
  slot_vec_t pair_grant[2];
  logic four_open;
  logic [1:0] pair_open;
  logic [1:0] pair_loads;
  logic take_four;
  logic take_pairs;
  logic prefer_four_q;

  // Candidates, before the take
  always_comb begin
    four_urgent = four_ready_i & gang_starve_i[0];
    four_ok = four_ready_i & ((starve_i == '0) ? '1 : four_urgent);
    four_urgent = four_urgent & four_ok;
    four_request = (four_urgent != '0) ? four_urgent : four_ok;
    for (int p = 0; p < 2; p++) begin
      pair_urgent[p] = pair_ready_i[p] & gang_starve_i[2*p];
      pair_ok[p] = pair_ready_i[p] & ((starve_i[2*p+:2] == 2'b00) ? '1 : pair_urgent[p]);
      pair_urgent[p] = pair_urgent[p] & pair_ok[p];
      pair_request[p] = (pair_urgent[p] != '0) ? pair_urgent[p] : pair_ok[p];
    end
  end

  // Four and pair alternation

  // A kind with no open slices has no candidate. Each pair's arbiter moves
  // only when its own slices take the grant.
  always_comb begin
    logic any_four;
    logic any_pair;
    logic urgent_pair;
    four_open = can_take_i == 4'hf;
    for (int p = 0; p < 2; p++) pair_open[p] = can_take_i[2*p+:2] == 2'b11;
    any_four = four_open && four_ok != '0;
    any_pair = (pair_open[0] && pair_ok[0] != '0) || (pair_open[1] && pair_ok[1] != '0);
    urgent_pair = (pair_open[0] && pair_urgent[0] != '0) || (pair_open[1] && pair_urgent[1] != '0);
    take_four = any_four && ((four_urgent != '0) || !any_pair || (prefer_four_q && !urgent_pair));
    take_pairs = any_pair && !take_four;
    for (int p = 0; p < 2; p++) pair_loads[p] = take_pairs && pair_open[p] && pair_ok[p] != '0;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_four_q <= 1'b0;
    end else if (four_open && four_ok != '0 &&
                 ((pair_open[0] && pair_ok[0] != '0) || (pair_open[1] && pair_ok[1] != '0))) begin
      prefer_four_q <= !take_four;
    end
  end

  gsc_rr_arb #(
      .N(MaxSlots)
  ) u_four_arb (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .req_i    (four_request),
      .advance_i(take_four),
      .gnt_o    (four_grant),
      /* verilator lint_off PINCONNECTEMPTY */
      .valid_o  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  for (genvar p = 0; p < 2; p++) begin : g_pair_arb
    gsc_rr_arb #(
        .N(MaxSlots)
    ) u_pair_arb (
        .clk      (clk),
        .rst_ni   (rst_ni),
        .req_i    (pair_request[p]),
        .advance_i(pair_loads[p]),
        .gnt_o    (pair_grant[p]),
        /* verilator lint_off PINCONNECTEMPTY */
        .valid_o  ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // Granted slots
  always_comb begin
    four_slot_o = '0;
    pair_slot_o = '0;
    for (int t = MaxSlots - 1; t >= 0; t--) begin
      if (four_grant[t]) four_slot_o = slot_t'(t);
      for (int p = 0; p < 2; p++) begin
        if (pair_grant[p][t]) pair_slot_o[p] = slot_t'(t);
      end
    end
  end

  // Member slices of the winners
  always_comb begin
    take_four_o = take_four;
    four_load_o = four_grant & {MaxSlots{take_four}};
    for (int p = 0; p < 2; p++) pair_load_o[p] = pair_grant[p] & {MaxSlots{pair_loads[p]}};
    for (int s = 0; s < MaxSlices; s++) begin
      load_o[s]   = take_four || pair_loads[s/2];
      slot_o[s]   = take_four ? four_slot_o : pair_slot_o[s/2];
      leader_o[s] = take_four ? warp_id(2'd0, four_slot_o) :
          warp_id(slice_t'(s & 2), pair_slot_o[s/2]);
    end
  end

  // Checks
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) (load_o & ~can_take_i) == '0)
  else $error("gsc_decode_gang: gang loaded into a slice that cannot take it");
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(four_grant & four_request))
  else $error("gsc_decode_gang: two gangs of four granted");
  assert property (@(posedge clk) disable iff (!rst_ni) !(take_four && take_pairs))
  else $error("gsc_decode_gang: gangs of four and pairs in one cycle");
`endif

endmodule
