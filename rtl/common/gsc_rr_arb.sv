// Round-robin arbiter: one grant per cycle, pointer moves past the winner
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
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req_i & priority_mask;
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign plain_gnt  = req_i & (~req_i + 1'b1);
  assign gnt_o      = (masked_req != '0) ? masked_gnt : plain_gnt;
  assign valid_o    = (req_i != '0);

  // Requesters above the last winner go first next time
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask <= '1;
    end else if (advance_i && valid_o) begin
      priority_mask <= ~((gnt_o << 1) - 1'b1) & ~gnt_o;
      if (gnt_o[N-1]) priority_mask <= '1;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(gnt_o))
  else $error("gsc_rr_arb: more than one grant");
  assert property (@(posedge clk) disable iff (!rst_ni) (gnt_o & ~req_i) == '0)
  else $error("gsc_rr_arb: grant without request");
  assert property (@(posedge clk) disable iff (!rst_ni) (req_i != '0) |-> (gnt_o != '0))
  else $error("gsc_rr_arb: request left without grant");
`endif

endmodule
