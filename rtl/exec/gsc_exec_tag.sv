// Writeback tags and slot presence
module gsc_exec_tag #(
    parameter int unsigned Depth = 3
) (
    input  logic               clk,
    input  logic               rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Opcode and operands belong to the lanes
    input  gsc_pkg::ex_req_t   req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gsc_pkg::lanes_t    data_i,
    output gsc_pkg::wb_t       wb_o,
    output gsc_pkg::slot_vec_t busy_slots_o
);

  import gsc_pkg::*;

  typedef struct packed {
    logic   busy;
    logic   valid;
    slot_t  slot;
    cta_t   cta;
    reg_t   rd;
    lmask_t mask;
  } tag_t;

  // Tag delay line
  tag_t [Depth-1:0] tag_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= '{
          busy: req_i.valid,
          valid: req_i.valid && req_i.wr_rd,
          slot: req_i.slot,
          cta: req_i.cta,
          rd: req_i.rd,
          mask: req_i.mask
      };
      for (int i = 1; i < Depth; i++) begin
        tag_q[i] <= tag_q[i-1];
      end
    end
  end

  // Writeback from the last tag
  assign wb_o = '{
          valid: tag_q[Depth-1].valid,
          slot: tag_q[Depth-1].slot,
          cta: tag_q[Depth-1].cta,
          rd: tag_q[Depth-1].rd,
          mask: tag_q[Depth-1].mask,
          data: data_i,
          sb_clear: tag_q[Depth-1].valid
      };

  // Slot presence
  always_comb begin
    busy_slots_o = '0;
    if (req_i.valid) busy_slots_o[req_i.slot] = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      if (tag_q[i].busy) busy_slots_o[tag_q[i].slot] = 1'b1;
    end
  end

endmodule
