// One column of one-read one-write macros, stacked in depth
//
// The write and the read port each decode their own upper address bits, and
// the choice of the last read is held to steer the output. The write mask of
// the macro is driven all ones, as the wrapper writes whole rows.
module gsc_asap7_rf_column
  import gsc_asap7_pkg::*;
#(
    parameter macro_e Macro = Regfile64x64,
    parameter int unsigned Depth = 64,
    parameter int unsigned AddrBits = 6,
    localparam int unsigned Bits = macro_bits(Macro)
) (
    input  logic                clk,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    output logic [    Bits-1:0] rdata_o,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [    Bits-1:0] wdata_i
);

  localparam int unsigned Rows = macro_rows(Macro);
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned Tiles = macro_tiles(Macro, Depth);
  localparam int unsigned TileBits = (Tiles > 1) ? $clog2(Tiles) : 1;

  logic [ RowBits-1:0]           read_row;
  logic [ RowBits-1:0]           write_row;
  logic [TileBits-1:0]           read_tile;
  logic [TileBits-1:0]           write_tile;
  logic [TileBits-1:0]           read_tile_q;
  logic [   Tiles-1:0][Bits-1:0] tile_rdata;

  // Address split
  assign read_row  = RowBits'(raddr_i);
  assign write_row = RowBits'(waddr_i);

  if (Tiles > 1) begin : g_select
    assign read_tile  = TileBits'(raddr_i >> RowBits);
    assign write_tile = TileBits'(waddr_i >> RowBits);

    always_ff @(posedge clk) begin
      if (re_i) read_tile_q <= read_tile;
    end
  end else begin : g_single
    assign read_tile   = '0;
    assign write_tile  = '0;
    assign read_tile_q = '0;
  end

  // Macros
  for (genvar t = 0; t < Tiles; t++) begin : g_tile
    logic read_enable;
    logic write_enable;

    assign read_enable  = re_i && (read_tile == TileBits'(t));
    assign write_enable = we_i && (write_tile == TileBits'(t));

    case (Macro)
      Regfile128x64: begin : g_macro
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (read_row),
            .rdata_out(tile_rdata[t]),
            .wclk     (clk),
            .wen_in   (write_enable),
            .waddr_in (write_row),
            .wdata_in (wdata_i),
            .wmask_in ({Bits{1'b1}})
        );
      end
      Regfile64x64: begin : g_macro
        fakeregfile_64x64 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (read_row),
            .rdata_out(tile_rdata[t]),
            .wclk     (clk),
            .wen_in   (write_enable),
            .waddr_in (write_row),
            .wdata_in (wdata_i),
            .wmask_in ({Bits{1'b1}})
        );
      end
      default:
      begin : g_macro
        fakeregfile_32x46 u_macro (
            .rclk     (clk),
            .ren_in   (read_enable),
            .raddr_in (read_row),
            .rdata_out(tile_rdata[t]),
            .wclk     (clk),
            .wen_in   (write_enable),
            .waddr_in (write_row),
            .wdata_in (wdata_i),
            .wmask_in ({Bits{1'b1}})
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
    assert (Macro >= FirstRegfile)
    else $error("gsc_asap7_rf_column: %s is not a one-read one-write macro", Macro.name());
  end
`endif

endmodule
