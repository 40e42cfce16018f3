// Control outputs of the core must be known once rst_ni is high
module gsc_port_xcheck
  import gsc_pkg::*;
(
    input logic     clk,
    input logic     rst_ni,
    input logic     cta_ready_o,
    input logic     done_valid_o,
    input axi_req_t axi_req_o,
    input apb_rsp_t apb_rsp_o,
    input logic     irq_o
);

  // Valids, readies, APB pready and pslverr, and the interrupt
  logic [9:0] control;
  int unsigned checked = 0;

  assign control = {
    cta_ready_o,
    done_valid_o,
    axi_req_o.aw_valid,
    axi_req_o.w_valid,
    axi_req_o.b_ready,
    axi_req_o.ar_valid,
    axi_req_o.r_ready,
    apb_rsp_o.pready,
    apb_rsp_o.pslverr,
    irq_o
  };

  always @(posedge clk) begin
    if (rst_ni === 1'b1) checked <= checked + 1;
  end

  // rst_ni itself must be known, or the disable would hide the outputs
  assert property (@(posedge clk) !$isunknown(rst_ni))
  else $error("gsc_port_xcheck: rst_ni unknown");

  assert property (@(posedge clk) disable iff (!rst_ni) !$isunknown(control))
  else $error("gsc_port_xcheck: unknown control output in %b", control);

endmodule

bind gsc_core_reduced gsc_port_xcheck u_port_xcheck (.*);
