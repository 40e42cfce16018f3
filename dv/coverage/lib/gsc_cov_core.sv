// Cover points of quiesce and the local reset with AXI reads outstanding
module gsc_cov_core (
    input logic clk,
    input logic rst_ni,
    input logic local_reset,
    input logic quiesce,
    input logic reads
);

  local_reset_reads :
  cover property (@(posedge clk) disable iff (!rst_ni) local_reset && reads);
  quiesce_reads :
  cover property (@(posedge clk) disable iff (!rst_ni) quiesce && !local_reset && reads);

endmodule
