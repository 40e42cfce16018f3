// One-read one-write RAM wrapper for ASAP7 synthesis, one-cycle read latency
//
// Arrays of up to 4,096 bits are built from flops as in the behavioral model,
// unless they fill most of one macro.
// Larger ones are tiled from the platform's fakeregfile macros, which have a
// read and a write port, in columns stacked in depth. A read and a write of
// the same row in one cycle return the old contents.
module gsc_ram_1r1w
  import gsc_asap7_pkg::*;
#(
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

  if (use_flops(1'b1, Depth, Width)) begin : g_flops
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (we_i) mem[waddr_i] <= wdata_i;
      if (re_i) rdata_o <= mem[raddr_i];
    end
  end else begin : g_macros
    localparam plan_t Plan = plan_macros(1'b1, Depth, Width);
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

      gsc_asap7_rf_column #(
          .Macro   (Macro),
          .Depth   (Depth),
          .AddrBits(AddrBits)
      ) u_column (
          .clk    (clk),
          .re_i   (re_i),
          .raddr_i(raddr_i),
          .rdata_o(padded_rdata[Low+:Bits]),
          .we_i   (we_i),
          .waddr_i(waddr_i),
          .wdata_i(padded_wdata[Low+:Bits])
      );
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) (re_i || we_i) |-> !$isunknown({re_i, we_i}))
  else $error("gsc_ram_1r1w: unknown enable");
`endif

endmodule
