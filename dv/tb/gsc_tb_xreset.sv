// Reset from unknown state: the two-slice build, APB reads and one CTA of EXIT instructions
module gsc_tb_xreset;

  timeunit 1ns; timeprecision 1ps;

  import gsc_pkg::*;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned IdleCycles = 64;
  localparam int unsigned DoneCycles = 4000;
  localparam logic [63:0] ExitInstr = 64'h6200_0000_0000_0000;
  localparam logic [31:0] CtaId = 32'd7;

  logic clk = 1'b0;
  logic rst_ni = 1'b1;
  logic cta_valid = 1'b0;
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
      .cta_valid_i(cta_valid),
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

  // Instruction fills, every slot EXIT. Ready is held high and the outputs
  // are read 100 ps after the falling edge, once the inputs set there have
  // settled, so a read or beat seen then is taken at the next rising edge.
  typedef struct {
    axi_id_t id;
    int unsigned beats;
  } fill_t;

  fill_t fills[$];
  bit beat_taken = 1'b0;
  int unsigned fill_count = 0;

  always @(negedge clk) begin
    if (beat_taken) begin
      fills[0].beats--;
      if (fills[0].beats == 0) void'(fills.pop_front());
    end

    axi_rsp.r_valid = fills.size() > 0;
    axi_rsp.r = '{id: '0, data: {(AxiDataBits / 64) {ExitInstr}}, resp: AxiOkay, last: 1'b0};
    if (fills.size() > 0) begin
      axi_rsp.r.id   = fills[0].id;
      axi_rsp.r.last = fills[0].beats == 1;
    end

    #0.1;
    beat_taken = axi_rsp.r_valid && axi_req.r_ready === 1'b1;
    if (rst_ni === 1'b1 && axi_req.ar_valid === 1'b1 && axi_rsp.ar_ready) begin
      fills.push_back('{id: axi_req.ar.id, beats: int'(axi_req.ar.len) + 1});
      fill_count++;
    end
  end

  task automatic launch_exit_cta();
    int unsigned waited = 0;
    @(negedge clk);
    cta_desc = '{
        invalidate: 1'b0,
        param_addr: 32'h0010_0000,
        gang_size: 3'd1,
        smem_bytes: '0,
        regs: 7'd8,
        threads: 11'd8,
        cta_id: CtaId,
        entry_pc: 32'h0000_1000
    };
    cta_valid = 1'b1;
    #0.1;
    while (cta_ready !== 1'b1 && waited < IdleCycles) begin
      @(negedge clk);
      #0.1;
      waited++;
    end
    @(negedge clk);
    cta_valid = 1'b0;
    if (waited == IdleCycles) begin
      $error("gsc_tb_xreset: launch not accepted");
      return;
    end

    waited = 0;
    while (done_valid !== 1'b1 && waited < DoneCycles) begin
      @(negedge clk);
      waited++;
    end
    if (done_valid !== 1'b1) $error("gsc_tb_xreset: no completion report");
    else if (done.cta_id !== CtaId || done.status !== StatusOk)
      $error("gsc_tb_xreset: report of CTA %0d with status %0d", done.cta_id, done.status);
    else $display("gsc_tb_xreset: CTA %0d reported OK after %0d fills", CtaId, fill_count);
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
    launch_exit_cta();
    apb_read(RegRecStatus);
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
