// One column of single-port macros, stacked in depth
//
// The upper address bits pick the macro that a request enables, and the
// choice of the last read is held to steer the output. A write to one macro
// leaves the others idle, so their outputs keep the last read.
module gsc_asap7_sp_column
  import gsc_asap7_pkg::*;
#(
    parameter macro_e Macro = Ram256x32,
    parameter int unsigned Depth = 256,
    parameter int unsigned AddrBits = 8,
    localparam int unsigned Bits = macro_bits(Macro)
) (
    input  logic                clk,
    input  logic                req_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] addr_i,
    input  logic [    Bits-1:0] wdata_i,
    output logic [    Bits-1:0] rdata_o
);

  localparam int unsigned Rows = macro_rows(Macro);
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned Tiles = macro_tiles(Macro, Depth);
  localparam int unsigned TileBits = (Tiles > 1) ? $clog2(Tiles) : 1;

  logic [ RowBits-1:0]           row;
  logic [TileBits-1:0]           tile;
  logic [TileBits-1:0]           read_tile_q;
  logic [   Tiles-1:0][Bits-1:0] tile_rdata;

  // Address split
  assign row = RowBits'(addr_i);

  if (Tiles > 1) begin : g_select
    assign tile = TileBits'(addr_i >> RowBits);

    always_ff @(posedge clk) begin
      if (req_i && !we_i) read_tile_q <= tile;
    end
  end else begin : g_single
    assign tile = '0;
    assign read_tile_q = '0;
  end

  // Macros
  for (genvar t = 0; t < Tiles; t++) begin : g_tile
    logic enable;

    assign enable = req_i && (tile == TileBits'(t));

    case (Macro)
      Ram256x256: begin : g_macro
        fakeram7_256x256 u_macro (
            .clk   (clk),
            .ce_in (enable),
            .we_in (we_i),
            .addr_in(row),
            .wd_in (wdata_i),
            .rd_out(tile_rdata[t])
        );
      end
      Ram256x32: begin : g_macro
        fakeram7_256x32 u_macro (
            .clk   (clk),
            .ce_in (enable),
            .we_in (we_i),
            .addr_in(row),
            .wd_in (wdata_i),
            .rd_out(tile_rdata[t])
        );
      end
      Ram256x34: begin : g_macro
        fakeram7_256x34 u_macro (
            .clk   (clk),
            .ce_in (enable),
            .we_in (we_i),
            .addr_in(row),
            .wd_in (wdata_i),
            .rd_out(tile_rdata[t])
        );
      end
      Ram64x256: begin : g_macro
        fakeram7_64x256 u_macro (
            .clk   (clk),
            .ce_in (enable),
            .we_in (we_i),
            .addr_in(row),
            .wd_in (wdata_i),
            .rd_out(tile_rdata[t])
        );
      end
      Ram128x64: begin : g_macro
        fakeram7_128x64 u_macro (
            .clk   (clk),
            .ce_in (enable),
            .we_in (we_i),
            .addr_in(row),
            .wd_in (wdata_i),
            .rd_out(tile_rdata[t])
        );
      end
      Ram64x21: begin : g_macro
        fakeram7_64x21 u_macro (
            .clk   (clk),
            .ce_in (enable),
            .we_in (we_i),
            .addr_in(row),
            .wd_in (wdata_i),
            .rd_out(tile_rdata[t])
        );
      end
      Ram64x25: begin : g_macro
        fakeram7_64x25 u_macro (
            .clk   (clk),
            .ce_in (enable),
            .we_in (we_i),
            .addr_in(row),
            .wd_in (wdata_i),
            .rd_out(tile_rdata[t])
        );
      end
      Ram64x28: begin : g_macro
        fakeram7_64x28 u_macro (
            .clk   (clk),
            .ce_in (enable),
            .we_in (we_i),
            .addr_in(row),
            .wd_in (wdata_i),
            .rd_out(tile_rdata[t])
        );
      end
      default:
      begin : g_macro
        fakeram7_2048x39 u_macro (
            .clk   (clk),
            .ce_in (enable),
            .we_in (we_i),
            .addr_in(row),
            .wd_in (wdata_i),
            .rd_out(tile_rdata[t])
        );
      end
    endcase
  end

  // Output select
  always_comb begin
    rdata_o = '0;
    for (int t = 0; t < Tiles; t++) begin
      if (read_tile_q == TileBits'(t)) rdata_o = tile_rdata[t];
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Macro < FirstRegfile)
    else $error("gsc_asap7_sp_column: %s is not a single-port macro", Macro.name());
  end
`endif

endmodule
