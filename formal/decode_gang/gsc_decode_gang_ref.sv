// Reference gang arbiter for the equivalence proof. It masks its requests
// with the slices' take before the round robins, as the issue rule states.
module gsc_decode_gang_ref (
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
    output gsc_pkg::warp_t [gsc_pkg::MaxSlices-1:0]                        leader_o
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
  logic take_four;
  logic take_pairs;
  logic prefer_four_q;

  // Candidates with open slices
  always_comb begin
    four_urgent = four_ready_i & gang_starve_i[0];
    four_ok = four_ready_i & {MaxSlots{can_take_i == 4'hf}};
    four_ok = four_ok & ((starve_i == '0) ? '1 : four_urgent);
    four_urgent = four_urgent & four_ok;
    four_request = (four_urgent != '0) ? four_urgent : four_ok;
    for (int p = 0; p < 2; p++) begin
      pair_urgent[p] = pair_ready_i[p] & gang_starve_i[2*p];
      pair_ok[p] = pair_ready_i[p] & {MaxSlots{can_take_i[2*p+:2] == 2'b11}};
      pair_ok[p] = pair_ok[p] & ((starve_i[2*p+:2] == 2'b00) ? '1 : pair_urgent[p]);
      pair_urgent[p] = pair_urgent[p] & pair_ok[p];
      pair_request[p] = (pair_urgent[p] != '0) ? pair_urgent[p] : pair_ok[p];
    end
  end

  // Four and pair alternation
  always_comb begin
    logic any_four;
    logic any_pair;
    logic urgent_pair;
    any_four = (four_ok != '0);
    any_pair = (pair_ok[0] != '0) || (pair_ok[1] != '0);
    urgent_pair = (pair_urgent[0] != '0) || (pair_urgent[1] != '0);
    take_four = any_four && ((four_urgent != '0) || !any_pair || (prefer_four_q && !urgent_pair));
    take_pairs = any_pair && !take_four;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_four_q <= 1'b0;
    end else if (four_ok != '0 && ((pair_ok[0] != '0) || (pair_ok[1] != '0))) begin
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
        .advance_i(take_pairs),
        .gnt_o    (pair_grant[p]),
        /* verilator lint_off PINCONNECTEMPTY */
        .valid_o  ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  // Member slices of the winners
  always_comb begin
    four_load_o = four_grant & {MaxSlots{take_four}};
    for (int p = 0; p < 2; p++) pair_load_o[p] = pair_grant[p] & {MaxSlots{take_pairs}};
    load_o   = '0;
    slot_o   = '0;
    leader_o = '0;
    if (take_four) begin
      for (int t = 0; t < MaxSlots; t++) begin
        if (four_grant[t]) begin
          for (int s = 0; s < 4; s++) begin
            load_o[s]   = 1'b1;
            slot_o[s]   = slot_t'(t);
            leader_o[s] = warp_id(2'd0, slot_t'(t));
          end
        end
      end
    end else if (take_pairs) begin
      for (int p = 0; p < 2; p++) begin
        for (int t = 0; t < MaxSlots; t++) begin
          if (pair_grant[p][t]) begin
            for (int m = 0; m < 2; m++) begin
              load_o[2*p+m]   = 1'b1;
              slot_o[2*p+m]   = slot_t'(t);
              leader_o[2*p+m] = warp_id(slice_t'(2 * p), slot_t'(t));
            end
          end
        end
      end
    end
  end

endmodule
