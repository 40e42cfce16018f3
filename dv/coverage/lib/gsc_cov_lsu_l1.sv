// Cover points of the MSHRs
module gsc_cov_lsu_l1 #(
    parameter int unsigned MshrCount = 64
) (
    input logic                 clk,
    input logic                 rst_ni,
    input logic                 merge,
    input logic [MshrCount-1:0] mshr_valid
);

  mshr_merge :
  cover property (@(posedge clk) disable iff (!rst_ni) merge);
  mshr_full :
  cover property (@(posedge clk) disable iff (!rst_ni) &mshr_valid);

endmodule
