// Cover point of a slice with every collector busy
module gsc_cov_collector #(
    parameter int unsigned Colls = 8
) (
    input logic             clk,
    input logic             rst_ni,
    input logic [Colls-1:0] busy
);

  collectors_all_busy :
  cover property (@(posedge clk) disable iff (!rst_ni) &busy);

endmodule
