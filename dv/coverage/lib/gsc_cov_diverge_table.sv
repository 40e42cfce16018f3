// Cover point of one slice's split and merge tables
module gsc_cov_diverge_table #(
    parameter int unsigned Splits = 8
) (
    input logic              clk,
    input logic              rst_ni,
    input logic              w_write,
    input logic [Splits-1:0] split_live
);

  eight_splits_live :
  cover property (@(posedge clk) disable iff (!rst_ni) w_write && &split_live);

endmodule
