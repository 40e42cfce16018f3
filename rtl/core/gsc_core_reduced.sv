// Reduced build of two slices with 16 warp slots, for place and route
module gsc_core_reduced
  import gsc_pkg::*;
(
    input  logic      clk,
    input  logic      rst_ni,
    input  logic      cta_valid_i,
    output logic      cta_ready_o,
    input  cta_desc_t cta_desc_i,
    output logic      done_valid_o,
    input  logic      done_ready_i,
    output done_t     done_o,
    output axi_req_t  axi_req_o,
    input  axi_rsp_t  axi_rsp_i,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output logic      irq_o
);

  gsc_core #(
      .Cfg(GscReducedCfg)
  ) u_core (
      .clk,
      .rst_ni,
      .cta_valid_i,
      .cta_ready_o,
      .cta_desc_i,
      .done_valid_o,
      .done_ready_i,
      .done_o,
      .axi_req_o,
      .axi_rsp_i,
      .apb_req_i,
      .apb_rsp_o,
      .irq_o
  );

endmodule
