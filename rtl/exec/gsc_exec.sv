// The INT, FMA and SFU pipes of one slice, each with a fixed latency and no stall
module gsc_exec #(
    /* verilator lint_off UNUSEDPARAM */
    // Sizes come from gsc_pkg, the parameters only keep the slice interface uniform
    parameter gsc_pkg::gsc_cfg_t Cfg   = gsc_pkg::GscFullCfg,
    parameter int unsigned       Slice = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic               clk,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the reset as their disable condition
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  gsc_pkg::ex_req_t   int_i,
    input  gsc_pkg::ex_req_t   fma_i,
    input  gsc_pkg::ex_req_t   sfu_i,
    output logic               sfu_ready_o,
    output gsc_pkg::wb_t       int_wb_o,
    output gsc_pkg::wb_t       fma_wb_o,
    output gsc_pkg::wb_t       sfu_wb_o,
    output gsc_pkg::slot_vec_t busy_slots_o
);

  import gsc_pkg::*;

  slot_vec_t int_busy;
  slot_vec_t fma_busy;
  slot_vec_t sfu_busy;

  gsc_exec_int u_int (
      .clk,
      .rst_ni,
      .req_i       (int_i),
      .wb_o        (int_wb_o),
      .busy_slots_o(int_busy)
  );

  gsc_exec_fma u_fma (
      .clk,
      .rst_ni,
      .req_i       (fma_i),
      .wb_o        (fma_wb_o),
      .busy_slots_o(fma_busy)
  );

  gsc_exec_sfu u_sfu (
      .clk,
      .rst_ni,
      .req_i       (sfu_i),
      .ready_o     (sfu_ready_o),
      .wb_o        (sfu_wb_o),
      .busy_slots_o(sfu_busy)
  );

  // Slot presence, one cycle late
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_slots_o <= '0;
    end else begin
      busy_slots_o <= int_busy | fma_busy | sfu_busy;
    end
  end

`ifndef SYNTHESIS
  // Pipe opcode ranges
  function automatic logic is_int_op(op_e op);
    return (op inside {[OpNop : OpS2r]});
  endfunction

  function automatic logic is_fma_op(op_e op);
    return (op inside {[OpFfma : OpU2f], [OpHfma2 : OpHmul2]});
  endfunction

  // Opcode routing
  assert property (@(posedge clk) disable iff (!rst_ni) int_i.valid |-> is_int_op(int_i.op))
  else $error("gsc_exec: INT pipe got opcode %h", int_i.op);

  assert property (@(posedge clk) disable iff (!rst_ni) fma_i.valid |-> is_fma_op(fma_i.op))
  else $error("gsc_exec: FMA pipe got opcode %h", fma_i.op);

  // Writeback latencies
  assert property (@(posedge clk) disable iff (!rst_ni)
                   int_i.valid && int_i.wr_rd |-> ##IntLatency int_wb_o.valid)
  else $error("gsc_exec: INT writeback missing");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   fma_i.valid && fma_i.wr_rd |-> ##FmaLatency fma_wb_o.valid)
  else $error("gsc_exec: FMA writeback missing");

  // SFU passes and writeback
  assert property (@(posedge clk) disable iff (!rst_ni)
                   sfu_i.valid |-> sfu_ready_o && (sfu_i.op inside {[OpRcp : OpLg2]}))
  else $error("gsc_exec: SFU request while busy or with opcode %h", sfu_i.op);

  assert property (@(posedge clk) disable iff (!rst_ni)
                   sfu_i.valid && sfu_i.wr_rd |-> ##(SfuLatency + 3) sfu_wb_o.valid)
  else $error("gsc_exec: SFU writeback missing");

  assert property (@(posedge clk) disable iff (!rst_ni) sfu_i.valid |=> !sfu_ready_o [* 3])
  else $error("gsc_exec: SFU ready during its passes");

  // Hand-off presence
  slot_vec_t handoff_slots;

  always_comb begin
    handoff_slots = '0;
    if (int_i.valid) handoff_slots[int_i.slot] = 1'b1;
    if (fma_i.valid) handoff_slots[fma_i.slot] = 1'b1;
    if (sfu_i.valid) handoff_slots[sfu_i.slot] = 1'b1;
    if (int_wb_o.valid) handoff_slots[int_wb_o.slot] = 1'b1;
    if (fma_wb_o.valid) handoff_slots[fma_wb_o.slot] = 1'b1;
    if (sfu_wb_o.valid) handoff_slots[sfu_wb_o.slot] = 1'b1;
  end

  slot_vec_t handoff_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      handoff_q <= '0;
    end else begin
      handoff_q <= handoff_slots;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) &(busy_slots_o | ~handoff_q))
  else $error("gsc_exec: slot of a request or writeback not marked busy");
`endif

endmodule
