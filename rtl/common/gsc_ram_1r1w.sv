// One-read one-write RAM model
module gsc_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [   Width-1:0] rdata_o,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   Width-1:0] wdata_i
);

  logic [Width-1:0] mem[Depth];

  // A read of the row being written returns the old contents.
  always_ff @(posedge clk) begin
    if (we_i) mem[waddr_i] <= wdata_i;
    if (re_i) rdata_o <= mem[raddr_i];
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
  // Enable check
  assert property (@(posedge clk) (re_i || we_i) |-> !$isunknown({re_i, we_i}))
  else $error("gsc_ram_1r1w: unknown enable");
`endif

endmodule
