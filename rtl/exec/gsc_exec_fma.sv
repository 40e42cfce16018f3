// FMA pipe of eight lanes
module gsc_exec_fma (
    input  logic               clk,
    input  logic               rst_ni,
    input  gsc_pkg::ex_req_t   req_i,
    output gsc_pkg::wb_t       wb_o,
    output gsc_pkg::slot_vec_t busy_slots_o
);

  import gsc_pkg::*;

  lanes_t result;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    gsc_fma_lane u_lane (
        .clk,
        .op_i    (req_i.op),
        .a_i     (req_i.a[lane]),
        .b_i     (req_i.b[lane]),
        .c_i     (req_i.c[lane]),
        .result_o(result[lane])
    );
  end

  gsc_exec_tag #(
      .Depth(FmaLatency)
  ) u_tag (
      .clk,
      .rst_ni,
      .req_i,
      .data_i(result),
      .wb_o,
      .busy_slots_o
  );

endmodule
