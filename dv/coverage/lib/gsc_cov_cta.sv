// Cover point of a descriptor held in the staging register
module gsc_cov_cta (
    input logic clk,
    input logic rst_ni,
    input logic waiting
);

  descriptor_staged :
  cover property (@(posedge clk) disable iff (!rst_ni) waiting);

endmodule
