module gsc_cov_ras_log
  import gsc_pkg::*;
#(
    parameter int unsigned NumErrSources = 15,
    localparam int unsigned EntryBits = $bits(err_rec_t) + 17
) (
    input logic                                   clk,
    input logic                                   rst_ni,
    input logic     [NumErrSources-1:0]           event_valid,
    input err_evt_t [NumErrSources-1:0]           event_q,
    input logic     [              1:0]           slot_valid,
    input logic     [              1:0][EntryBits-1:0] slot_entry,
    input logic     [NumErrSources-1:0]           plain_wait,
    input logic     [NumErrSources-1:0]           moving,
    input logic     [              4:0]           count,
    input logic     [NumErrSources-1:0]           dropped,
    input logic     [             15:0]           overflow
);

  // Raised and recorded classes, one bit per class code
  /* verilator lint_off UNUSEDSIGNAL */  // codes without a cover point
  logic [31:0] raised;
  logic [31:0] recorded;
  err_rec_t [1:0] slot_rec;

  assign slot_rec[0] = slot_entry[0][$bits(err_rec_t)-1:0];
  assign slot_rec[1] = slot_entry[1][$bits(err_rec_t)-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    raised   = '0;
    recorded = '0;
    for (int i = 0; i < NumErrSources; i++) begin
      if (event_valid[i]) raised[event_q[i].rec.cls] = 1'b1;
    end
    for (int k = 0; k < 2; k++) begin
      if (slot_valid[k]) recorded[slot_rec[k].cls] = 1'b1;
    end
  end

  error_class_rf_corrected :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrRfCorrected]);
  error_class_rf_uncorrected :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrRfUncorrected]);
  error_class_smem_corrected :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrSmemCorrected]);
  error_class_smem_uncorrected :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrSmemUncorrected]);
  error_class_icache_parity :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrIcacheParity]);
  error_class_l1_parity :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrL1Parity]);
  error_class_table_parity :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrTableParity]);
  error_class_axi_read :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrAxiRead]);
  error_class_axi_write :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrAxiWrite]);
  error_class_axi_fill :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrAxiFill]);
  error_class_misaligned :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrMisaligned]);
  error_class_smem_range :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrSmemRange]);
  error_class_invalid_op :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrInvalidOp]);
  error_class_watchdog :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrWatchdog]);
  error_class_barrier :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrBarrier]);
  error_class_launch :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrLaunch]);
  error_class_rf_unconsumed :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrRfUnconsumed]);
  error_class_table_corrected :
  cover property (@(posedge clk) disable iff (!rst_ni) raised[ErrTableCorrected]);

  watchdog_record :
  cover property (@(posedge clk) disable iff (!rst_ni) recorded[ErrWatchdog]);
  barrier_record :
  cover property (@(posedge clk) disable iff (!rst_ni) recorded[ErrBarrier]);

  error_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_ni) count == 5'd16);

  // The overflow count moves two cycles after the drop
  logic dropped_q;
  logic dropped_qq;
  logic [15:0] overflow_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q  <= 1'b0;
      dropped_qq <= 1'b0;
      overflow_q <= '0;
    end else begin
      dropped_q  <= dropped != '0;
      dropped_qq <= dropped_q;
      overflow_q <= overflow;
    end
  end

  record_dropped_overflow :
  cover property (@(posedge clk) disable iff (!rst_ni) dropped_qq && overflow != overflow_q);

  // A record without irq held back by the reserve while entries are still free
  four_free_hold :
  cover property (@(posedge clk) disable iff (!rst_ni)
      (plain_wait & ~moving) != '0 && count >= 5'd12 && count < 5'd16);

endmodule
