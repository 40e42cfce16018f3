// Per-warp register scoreboard
module gsc_decode_sb (
    input logic clk,
    input logic rst_ni,

    input gsc_pkg::sb_clear_t [gsc_pkg::MaxSlices-1:0][gsc_pkg::NumBanks-1:0] sb_clear_i,

    // Issues per warp
    input gsc_pkg::warp_vec_t                        issue_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the destination fields matter here
    input gsc_pkg::dec_t      [gsc_pkg::MaxWarps-1:0] issue_dec_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input gsc_pkg::warp_vec_t                        issue_mem_i,

    // Halts, kills, frees and placements
    input gsc_pkg::warp_vec_t mem_drop_i,
    input gsc_pkg::warp_vec_t clear_i,

    output logic [gsc_pkg::MaxWarps-1:0][gsc_pkg::NumRegs-1:0] pending_o
);

  import gsc_pkg::*;

  typedef logic [NumRegs-1:0] reg_vec_t;

  reg_vec_t sb_q[MaxWarps];
  reg_vec_t sb_d[MaxWarps];
  warp_vec_t mem_wr_q;
  warp_vec_t mem_wr_d;
  reg_t mem_rd_q[MaxWarps];
  reg_t mem_rd_d[MaxWarps];

  // Next state
  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      sb_d[w] = sb_q[w];
      mem_rd_d[w] = mem_rd_q[w];
    end
    mem_wr_d = mem_wr_q;

    // Writebacks
    for (int s = 0; s < MaxSlices; s++) begin
      for (int b = 0; b < NumBanks; b++) begin
        if (sb_clear_i[s][b].valid) begin
          automatic warp_t warp = warp_id(slice_t'(s), sb_clear_i[s][b].slot);
          sb_d[warp][sb_clear_i[s][b].rd] = 1'b0;
          if (mem_rd_q[warp] == sb_clear_i[s][b].rd) mem_wr_d[warp] = 1'b0;
        end
      end
    end

    // Issue
    for (int w = 0; w < MaxWarps; w++) begin
      if (issue_i[w]) begin
        if (issue_dec_i[w].wr_rd) sb_d[w][issue_dec_i[w].rd] = 1'b1;
        if (issue_mem_i[w]) begin
          mem_wr_d[w] = issue_dec_i[w].wr_rd;
          mem_rd_d[w] = issue_dec_i[w].rd;
        end
      end
    end

    // We clear the destination of the warp's last memory instruction on an LSU
    // fault, because no writeback comes for the faulting instruction.
    for (int w = 0; w < MaxWarps; w++) begin
      if (mem_drop_i[w]) begin
        if (mem_wr_q[w]) sb_d[w][mem_rd_q[w]] = 1'b0;
        mem_wr_d[w] = 1'b0;
      end
      if (clear_i[w]) begin
        sb_d[w] = '0;
        mem_wr_d[w] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) pending_o[w] = sb_q[w];
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < MaxWarps; w++) sb_q[w] <= '0;
      mem_wr_q <= '0;
    end else begin
      for (int w = 0; w < MaxWarps; w++) sb_q[w] <= sb_d[w];
      mem_wr_q <= mem_wr_d;
    end
  end

  // Memory destination without reset
  always_ff @(posedge clk) begin
    for (int w = 0; w < MaxWarps; w++) mem_rd_q[w] <= mem_rd_d[w];
  end

  // Checks
`ifndef SYNTHESIS
  for (genvar w = 0; w < MaxWarps; w++) begin : g_waw_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     issue_i[w] && issue_dec_i[w].wr_rd |-> !sb_q[w][issue_dec_i[w].rd])
    else $error("gsc_decode_sb: warp %0d issued a write to a pending register", w);
  end
`endif

endmodule
