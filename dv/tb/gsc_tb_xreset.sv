// Reset from unknown state: the two-slice build, idle ports and a few APB reads
module gsc_tb_xreset;

  timeunit 1ns; timeprecision 1ps;

  import gsc_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned IdleCycles = 64;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  cta_desc_t cta_desc = '0;
  axi_rsp_t axi_rsp = '0;
  apb_req_t apb_req = '0;

  logic cta_ready;
  logic done_valid;
  done_t done;
  axi_req_t axi_req;
  apb_rsp_t apb_rsp;
  logic irq;

  always #1.25 clk = ~clk;

  gsc_core_reduced dut (
      .clk(clk),
      .rst_ni(rst_ni),
      .cta_valid_i(1'b0),
      .cta_ready_o(cta_ready),
      .cta_desc_i(cta_desc),
      .done_valid_o(done_valid),
      .done_ready_i(1'b1),
      .done_o(done),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .apb_req_i(apb_req),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq)
  );

  // Setup and access phases, inputs changed on the falling edge
  task automatic apb_read(input logic [11:0] addr);
    int unsigned waited = 0;
    @(negedge clk);
    apb_req = '{paddr: addr, psel: 1'b1, penable: 1'b0, pwrite: 1'b0, pwdata: '0};
    @(negedge clk);
    apb_req.penable = 1'b1;
    while (apb_rsp.pready !== 1'b1 && waited < 16) begin
      @(negedge clk);
      waited++;
    end
    if (apb_rsp.pready !== 1'b1) $error("gsc_tb_xreset: APB read of 0x%03h not answered", addr);
    else $display("gsc_tb_xreset: APB read of 0x%03h gave %h", addr, apb_rsp.prdata);
    apb_req = '0;
  endtask

  // rst_ni falls before the first rising edge, as the flops reset on that
  // edge. With +skip_reset it never falls, which the port checker must catch.
  initial begin
    #0.5;
    if (!$test$plusargs("skip_reset")) rst_ni = 1'b0;
    repeat (ResetCycles) @(negedge clk);
    axi_rsp.aw_ready = 1'b1;
    axi_rsp.w_ready = 1'b1;
    axi_rsp.ar_ready = 1'b1;
    rst_ni = 1'b1;
    repeat (IdleCycles) @(negedge clk);
    apb_read(RegId);
    apb_read(RegStatus);
    apb_read(RegRecStatus);
    apb_read(RegIrqStatus);
    repeat (IdleCycles) @(negedge clk);
    if (dut.u_port_xcheck.checked < 2 * IdleCycles) $error("gsc_tb_xreset: too few cycles checked");
    $display("gsc_tb_xreset: %0d cycles checked after reset", dut.u_port_xcheck.checked);
    $finish;
  end

  initial begin
    #100us;
    $error("gsc_tb_xreset: the run did not finish");
    $finish;
  end

endmodule
