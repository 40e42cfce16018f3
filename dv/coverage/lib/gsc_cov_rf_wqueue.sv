// Cover point of a full register-file write queue
module gsc_cov_rf_wqueue #(
    parameter int unsigned CountBits = 4,
    parameter int unsigned Depth = 8
) (
    input logic                 clk,
    input logic                 rst_ni,
    input logic [CountBits-1:0] count
);

  rf_write_queue_full :
  cover property (@(posedge clk) disable iff (!rst_ni) 32'(count) == Depth);

endmodule
