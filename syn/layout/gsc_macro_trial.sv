// One macro behind its RAM wrapper column, for a layout of that shape alone
//
// Every port of the column is registered on both sides, so each macro pin
// sits on a timed path from or to a flop, as it would inside a unit.
module gsc_macro_trial
  import gsc_asap7_pkg::*;
#(
    parameter macro_e Macro = Regfile64x64,
    localparam int unsigned Depth = macro_rows(Macro),
    localparam int unsigned Width = macro_bits(Macro),
    localparam int unsigned AddrBits = $clog2(Depth)
) (
    input  logic                clk,
    input  logic                rst_ni,
    input  logic                re_i,
    input  logic [AddrBits-1:0] raddr_i,
    input  logic                we_i,
    input  logic [AddrBits-1:0] waddr_i,
    input  logic [   Width-1:0] wdata_i,
    output logic [   Width-1:0] rdata_o
);

  logic                re_q;
  logic                we_q;
  logic [AddrBits-1:0] raddr_q;
  logic [AddrBits-1:0] waddr_q;
  logic [   Width-1:0] wdata_q;
  logic [   Width-1:0] rdata;

  // Input registers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      re_q <= 1'b0;
      we_q <= 1'b0;
    end else begin
      re_q <= re_i;
      we_q <= we_i;
    end
  end

  always_ff @(posedge clk) begin
    raddr_q <= raddr_i;
    waddr_q <= waddr_i;
    wdata_q <= wdata_i;
  end

  // Macro
  if (Macro >= FirstRegfile) begin : g_regfile
    gsc_asap7_rf_column #(
        .Macro   (Macro),
        .Depth   (Depth),
        .AddrBits(AddrBits)
    ) u_column (
        .clk    (clk),
        .re_i   (re_q),
        .raddr_i(raddr_q),
        .rdata_o(rdata),
        .we_i   (we_q),
        .waddr_i(waddr_q),
        .wdata_i(wdata_q)
    );
  end else begin : g_single_port
    // The single-port shapes take the write when both are requested
    gsc_asap7_sp_column #(
        .Macro   (Macro),
        .Depth   (Depth),
        .AddrBits(AddrBits)
    ) u_column (
        .clk    (clk),
        .req_i  (re_q || we_q),
        .we_i   (we_q),
        .addr_i (we_q ? waddr_q : raddr_q),
        .wdata_i(wdata_q),
        .rdata_o(rdata)
    );
  end

  // Output register
  always_ff @(posedge clk) begin
    rdata_o <= rdata;
  end

endmodule
