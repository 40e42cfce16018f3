// Single-port RAM wrapper for ASAP7 synthesis, one-cycle read latency
//
// Arrays of up to 4,096 bits are built from flops as in the behavioral model,
// unless they fill most of one macro.
// Larger ones are tiled from the platform's single-port fakeram macros in
// columns, each column stacked in depth, and the cheapest tiling by placed area
// is chosen at elaboration. Unlike the behavioral model, rdata_o is not held
// across a write to the macro that was read last.
module gsc_ram_sp
  import gsc_asap7_pkg::*;
#(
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

  if (use_flops(1'b0, Depth, Width)) begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (req_i) begin
        if (we_i) mem[addr_i] <= wdata_i;
        else rdata_o <= mem[addr_i];
      end
    end
  end else begin : g_macros
    localparam plan_t Plan = plan_macros(1'b0, Depth, Width);
    localparam int unsigned Columns = Plan.main_columns + Plan.rest_columns;
    localparam int unsigned PaddedBits = plan_bits(Plan);

    logic [PaddedBits-1:0] padded_wdata;
    /* verilator lint_off UNUSEDSIGNAL */
    // Bits above Width are written as zero and never read
    logic [PaddedBits-1:0] padded_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign padded_wdata = PaddedBits'(wdata_i);
    assign rdata_o = padded_rdata[Width-1:0];

    for (genvar column = 0; column < Columns; column++) begin : g_column
      localparam macro_e Macro = column_macro(Plan, column);
      localparam int unsigned Low = column_low(Plan, column);
      localparam int unsigned Bits = macro_bits(Macro);

      gsc_asap7_sp_column #(
          .Macro   (Macro),
          .Depth   (Depth),
          .AddrBits(AddrBits)
      ) u_column (
          .clk    (clk),
          .req_i  (req_i),
          .we_i   (we_i),
          .addr_i (addr_i),
          .wdata_i(padded_wdata[Low+:Bits]),
          .rdata_o(padded_rdata[Low+:Bits])
      );
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) req_i |-> !$isunknown({we_i, addr_i}))
  else $error("gsc_ram_sp: unknown control on a request");
  assert property (@(posedge clk) req_i |-> 32'(addr_i) < Depth)
  else $error("gsc_ram_sp: address out of range");
`endif

endmodule
