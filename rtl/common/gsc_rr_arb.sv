// Round-robin arbiter
module gsc_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         advance_i,
    output logic [N-1:0] gnt_o,
    output logic         valid_o
);

  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_below;
  logic [N-1:0] plain_below;
  logic [N-1:0] winner_below;

  // We build the prefix OR as a tree of shifts. The usual x & -x becomes a
  // carry chain across all requesters, too slow for the 128 warps of decode.
  function automatic logic [N-1:0] any_below(logic [N-1:0] bits);
    logic [N-1:0] acc;
    acc = bits << 1;
    for (int step = 1; step < N; step *= 2) acc = acc | (acc << step);
    return acc;
  endfunction

  // Grant selection
  assign masked_req = req_i & priority_mask;
  assign masked_below = any_below(masked_req);
  assign plain_below = any_below(req_i);
  assign winner_below = (masked_req != '0) ? masked_below : plain_below;
  assign gnt_o = (masked_req != '0) ? (masked_req & ~masked_below) : (req_i & ~plain_below);
  assign valid_o = (req_i != '0);

  // Priority pointer
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask <= '1;
    end else if (advance_i && valid_o) begin
      priority_mask <= winner_below;
      if (gnt_o[N-1]) priority_mask <= '1;
    end
  end

`ifndef SYNTHESIS
  // Grant checks
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("gsc_rr_arb: more than one grant");
  assert property (@(posedge clk) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("gsc_rr_arb: grant without request");
  assert property (@(posedge clk) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0))
  else $error("gsc_rr_arb: request left without grant");
`endif

endmodule
