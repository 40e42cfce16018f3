// Cover point of three same-bank sources meeting a queued scrub of that bank
module gsc_cov_coll_arb #(
    parameter int unsigned Colls = 8,
    parameter int unsigned Banks = 4,
    parameter int unsigned BankBits = 2
) (
    input logic                                clk,
    input logic                                rst_ni,
    input logic [Colls-1:0][2:0]               req,
    input logic [Colls-1:0][2:0][BankBits-1:0] req_bank,
    input logic [Banks-1:0]                    scrub_valid
);

  logic collide;

  always_comb begin
    collide = 1'b0;
    for (int coll = 0; coll < Colls; coll++) begin
      if (&req[coll] && req_bank[coll][0] == req_bank[coll][1] &&
          req_bank[coll][0] == req_bank[coll][2] && scrub_valid[req_bank[coll][0]]) begin
        collide = 1'b1;
      end
    end
  end

  same_bank_sources_scrub :
  cover property (@(posedge clk) disable iff (!rst_ni) collide);

endmodule
