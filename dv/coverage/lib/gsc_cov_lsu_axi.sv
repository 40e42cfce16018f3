// Cover points of the AXI master's outstanding reads and writes
module gsc_cov_lsu_axi #(
    parameter int unsigned CountBits = 7,
    parameter int unsigned WriteCountBits = 6,
    parameter int unsigned DataReads = 64,
    parameter int unsigned ReadLimit = 68,
    parameter int unsigned MaxWrites = 32
) (
    input logic                      clk,
    input logic                      rst_ni,
    input logic [     CountBits-1:0] reads,
    input logic [WriteCountBits-1:0] writes
);

  reads_64 :
  cover property (@(posedge clk) disable iff (!rst_ni) 32'(reads) >= DataReads);
  reads_64_fills_4 :
  cover property (@(posedge clk) disable iff (!rst_ni) 32'(reads) == ReadLimit);
  writes_32 :
  cover property (@(posedge clk) disable iff (!rst_ni) 32'(writes) == MaxWrites);

endmodule
