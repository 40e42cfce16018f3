// Single-port RAM wrapper, behavioral model
module gsc_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                req_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

  // Arrays over 4,096 bits become macros through the mapping in syn/, so
  // this array must stay a plain unreset memory.
  logic [Width-1:0] mem[Depth];

  // Array access
  always_ff @(posedge clk) begin
    if (req_i) begin
      if (we_i) mem[addr_i] <= wdata_i;
      else rdata_o <= mem[addr_i];
    end
  end

  // Fault injection hooks
`ifdef GSC_FAULT_INJECT
  import "DPI-C" context function void gsc_ram_register(
    input string path,
    input int depth,
    input int width
  );
  export "DPI-C" function gsc_ram_flip;

  function automatic void gsc_ram_flip(input int row, input int bit_index);
    mem[row][bit_index] = ~mem[row][bit_index];
  endfunction

  initial gsc_ram_register($sformatf("%m"), Depth, Width);
`endif

`ifndef SYNTHESIS
  // Request checks
  assert property (@(posedge clk) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("gsc_ram_sp: unknown control on a request");
  if (Depth != (1 << AddrBits)) begin : g_range_check
    assert property (@(posedge clk) req_i |-> int'(addr_i) < int'(Depth))
    else $error("gsc_ram_sp: address out of range");
  end
`endif

endmodule
