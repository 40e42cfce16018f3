// Ports-only testbench around the two-slice build, for its netlist
module gsc_tb_gate (
    input logic clk,
    input logic rst_ni
);

  import gsc_pkg::*;

  localparam int unsigned DescBits = $bits(cta_desc_t);
  localparam int unsigned DoneBits = $bits(done_t);
  localparam int unsigned AxiReqBits = $bits(axi_req_t);
  localparam int unsigned AxiRspBits = $bits(axi_rsp_t);
  localparam int unsigned ApbReqBits = $bits(apb_req_t);
  localparam int unsigned ApbRspBits = $bits(apb_rsp_t);

  import "DPI-C" context function void gsc_tb_init(
    input int num_slices,
    input int warps_per_slice,
    input int desc_bits,
    input int done_bits,
    input int axi_req_bits,
    input int axi_rsp_bits,
    input int apb_req_bits,
    input int apb_rsp_bits,
    input int issue_bits,
    input int wb_bits,
    input int warp_init_bits,
    input int cta_info_bits
  );

  import "DPI-C" function void gsc_tb_step(
    input bit rst_n,
    input bit cta_ready,
    input bit done_valid,
    input bit [DoneBits-1:0] done,
    input bit [AxiReqBits-1:0] axi_req,
    input bit [ApbRspBits-1:0] apb_rsp,
    input bit irq,
    output bit cta_valid,
    output bit [DescBits-1:0] cta_desc,
    output bit done_ready,
    output bit [AxiRspBits-1:0] axi_rsp,
    output bit [ApbReqBits-1:0] apb_req
  );

  // The harness links against both hooks of the RTL testbench. The netlist
  // has no RAM model or gang table to flip, so a call reports that.
  export "DPI-C" function gsc_tb_gang_flip;
  function automatic int gsc_tb_gang_flip(input int pair, input int slot, input int bit_index);
    return 0;
  endfunction

  export "DPI-C" function gsc_ram_flip;
  function automatic void gsc_ram_flip(input int row, input int bit_index);
    $error("gsc_tb_gate: no RAM of the netlist can flip a bit");
  endfunction

  // Core inputs, updated by the harness after every edge
  bit cta_valid;
  bit [DescBits-1:0] cta_desc;
  bit done_ready;
  bit [AxiRspBits-1:0] axi_rsp;
  bit [ApbReqBits-1:0] apb_req;

  logic cta_ready;
  logic done_valid;
  logic [DoneBits-1:0] done;
  logic [AxiReqBits-1:0] axi_req;
  logic [ApbRspBits-1:0] apb_rsp;
  logic irq;

  gsc_core_reduced dut (
      .clk(clk),
      .rst_ni(rst_ni),
      .cta_valid_i(cta_valid),
      .cta_ready_o(cta_ready),
      .cta_desc_i(cta_desc),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready),
      .done_o(done),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq)
  );

  // Zero widths tell the harness that no observation point is driven
  initial begin
    gsc_tb_init(GscReducedCfg.num_slices, GscReducedCfg.warps_per_slice, DescBits, DoneBits,
                AxiReqBits, AxiRspBits, ApbReqBits, ApbRspBits, 0, 0, 0, 0);
  end

  always @(posedge clk) begin
    bit next_cta_valid;
    bit [DescBits-1:0] next_cta_desc;
    bit next_done_ready;
    bit [AxiRspBits-1:0] next_axi_rsp;
    bit [ApbReqBits-1:0] next_apb_req;

    gsc_tb_step(rst_ni, cta_ready, done_valid, done, axi_req, apb_rsp, irq, next_cta_valid,
                next_cta_desc, next_done_ready, next_axi_rsp, next_apb_req);
    cta_valid <= next_cta_valid;
    cta_desc <= next_cta_desc;
    done_ready <= next_done_ready;
    axi_rsp <= next_axi_rsp;
    apb_req <= next_apb_req;
  end

endmodule
