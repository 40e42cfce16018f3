// Register file of one slice, four banks with a write queue each. Pipe
// writebacks were reserved at dispatch and always find room, while the LSU has
// its own share of every queue. The collector's arbiter decides which access
// each bank makes, and the bank executes it one cycle later.
module gsc_regfile
  import gsc_pkg::*;
  import gsc_rf_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    parameter int unsigned Slice = 0
) (
    input  logic                                      clk,
    input  logic                                      rst_ni,
    input  wb_t                                       int_wb_i,
    input  wb_t                                       fma_wb_i,
    input  wb_t                                       sfu_wb_i,
    input  wb_t                                       lsu_wb_i,
    output logic                                      lsu_wb_ready_o,
    input  rf_clear_t                                 rf_clear_i,
    output logic                                      rf_clear_done_o,
    input  cta_vec_t                                  cta_dead_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the ownership check reads warp initialization
    input  warp_init_t                                warp_init_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output slot_vec_t                                 busy_slots_o,
    output sb_clear_t [NumBanks-1:0]                  sb_clear_o,
    output wb_t       [NumBanks-1:0]                  wr_obs_o,
    input  rf_cmd_t   [NumBanks-1:0]                  rf_cmd_i,
    input  row_t      [MaxSlots-1:0]                  row_base_i,
    output code_row_t [NumBanks-1:0]                  rd_data_o,
    output logic      [NumBanks-1:0][WqCountBits-1:0] wq_count_o,
    output logic      [NumBanks-1:0]                  wq_head_partial_o,
    output logic      [NumBanks-1:0]                  wq_credit_o
);

  localparam int unsigned Rows = Cfg.rf_rows;
  localparam int unsigned LsuCountBits = $clog2(WqLsuEntries + 1);

  wb_t [WqPorts-1:0] source;
  logic [WqPorts-1:0] source_push;
  wq_entry_t [WqPorts-1:0] source_entry;
  bank_t [WqPorts-1:0] source_bank;

  wq_entry_t [NumBanks-1:0] head;
  logic [NumBanks-1:0] pop;
  logic [NumBanks-1:0][LsuCountBits-1:0] lsu_count;
  logic lsu_ready_q;

  slot_vec_t [NumBanks-1:0] queue_slots;
  logic [NumBanks-1:0] rmw_busy;
  slot_t [NumBanks-1:0] rmw_slot;
  logic [NumBanks-1:0] bank_write;
  wq_entry_t [NumBanks-1:0] bank_write_entry;
  logic [NumBanks-1:0] bank_scrub;
  row_t [NumBanks-1:0] bank_scrub_row;
  slot_vec_t busy_slots_q;

  rf_clear_t clear_q;
  logic [Rows-1:0] clear_rows;
  logic clear_done_q;

  // Writeback sources, port order
  assign source[0] = int_wb_i;
  assign source[1] = fma_wb_i;
  assign source[2] = sfu_wb_i;
  assign source[3] = lsu_wb_i;

  // Queue entries
  always_comb begin
    for (int port = 0; port < WqPorts; port++) begin
      source_push[port] = source[port].valid;
      source_bank[port] = bank_of(source[port].slot, source[port].rd);
      source_entry[port].slot = source[port].slot;
      source_entry[port].cta = source[port].cta;
      source_entry[port].rd = source[port].rd;
      source_entry[port].row = row_of(row_base_i[source[port].slot], source[port].rd);
      source_entry[port].mask = source[port].mask;
      source_entry[port].data = source[port].data;
      source_entry[port].sb_clear = source[port].sb_clear;
      source_entry[port].from_lsu = (port == WqPorts - 1);
    end
    source_push[WqPorts-1] = lsu_wb_i.valid & lsu_ready_q;
  end

  // Banks and their queues
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    // Pushes for this bank
    logic [WqPorts-1:0] bank_push;

    always_comb begin
      for (int port = 0; port < WqPorts; port++) begin
        bank_push[port] = source_push[port] & (source_bank[port] == bank_t'(bank));
      end
    end

    gsc_rf_wqueue u_queue (
        .clk        (clk),
        .rst_ni     (rst_ni),
        .push_i     (bank_push),
        .push_data_i(source_entry),
        .pop_i      (pop[bank]),
        .head_o     (head[bank]),
        .count_o    (wq_count_o[bank]),
        .slots_o    (queue_slots[bank])
    );

    gsc_rf_bank #(
        .Cfg(Cfg)
    ) u_bank (
        .clk         (clk),
        .rst_ni      (rst_ni),
        .cmd_i       (rf_cmd_i[bank]),
        .head_i      (head[bank]),
        .pop_o       (pop[bank]),
        .clear_i     (clear_q.valid),
        .clear_rows_i(clear_rows),
        .cta_dead_i  (cta_dead_i),
        .rd_data_o   (rd_data_o[bank]),
        .obs_o       (wr_obs_o[bank]),
        .sb_clear_o  (sb_clear_o[bank]),
        .write_o     (bank_write[bank]),
        .write_entry_o(bank_write_entry[bank]),
        .scrub_write_o(bank_scrub[bank]),
        .scrub_row_o (bank_scrub_row[bank]),
        .rmw_busy_o  (rmw_busy[bank]),
        .rmw_slot_o  (rmw_slot[bank])
    );

    // Collector status
    assign wq_head_partial_o[bank] = ~(&head[bank].mask);
    assign wq_credit_o[bank] = pop[bank] & ~head[bank].from_lsu;

    // LSU share of this queue
    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        lsu_count[bank] <= '0;
      end else begin
        lsu_count[bank] <= lsu_count[bank] + LsuCountBits'(bank_push[WqPorts-1])
                         - LsuCountBits'(pop[bank] & head[bank].from_lsu);
      end
    end

`ifndef SYNTHESIS
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset synchronously on purpose
    assert property (@(posedge clk) disable iff (!rst_ni) pop[bank] |-> wq_count_o[bank] != '0)
    else $error("gsc_regfile: slice %0d bank %0d popped an empty queue", Slice, bank);
    assert property (@(posedge clk) disable iff (!rst_ni) lsu_count[bank] <= LsuCountBits'(WqLsuEntries))
    else $error("gsc_regfile: slice %0d bank %0d LSU share overrun", Slice, bank);
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

  // LSU ready looks one cycle ahead, so it stays a flop. Every bank must have
  // a free LSU entry because the target bank is not known in advance.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lsu_ready_q <= 1'b0;
    end else begin
      lsu_ready_q <= 1'b1;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (lsu_count[bank] + LsuCountBits'(source_push[WqPorts-1] && source_bank[WqPorts-1] == bank_t'(bank))
            - LsuCountBits'(pop[bank] & head[bank].from_lsu) >= LsuCountBits'(WqLsuEntries)) begin
          lsu_ready_q <= 1'b0;
        end
      end
    end
  end

  assign lsu_wb_ready_o = lsu_ready_q;

  // Slot presence
  slot_vec_t busy_slots_d;

  always_comb begin
    busy_slots_d = '0;
    for (int port = 0; port < WqPorts; port++) begin
      if (source_push[port]) busy_slots_d[source[port].slot] = 1'b1;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      busy_slots_d |= queue_slots[bank];
      if (rmw_busy[bank]) busy_slots_d[rmw_slot[bank]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_slots_q <= '0;
    end else begin
      busy_slots_q <= busy_slots_d;
    end
  end

  assign busy_slots_o = busy_slots_q;

  // Row clear
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q <= '0;
      clear_done_q <= 1'b0;
    end else begin
      clear_q <= rf_clear_i;
      clear_done_q <= clear_q.valid;
    end
  end

  // Rows in the clear range
  always_comb begin
    for (int row = 0; row < Rows; row++) begin
      clear_rows[row] = ({1'b0, row_t'(row)} >= {1'b0, clear_q.row_base})
                      && ({1'b0, row_t'(row)} < {1'b0, clear_q.row_base} + 9'(clear_q.row_count));
    end
  end

  assign rf_clear_done_o = clear_done_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Assertions sample the reset synchronously on purpose

  // LSU writeback known
  assert property (@(posedge clk) disable iff (!rst_ni) lsu_wb_i.valid && lsu_wb_ready_o |-> !$isunknown(
      lsu_wb_i
  ))
  else $error("gsc_regfile: unknown LSU writeback");

  // Row ownership
  cta_t [MaxSlots-1:0] owner_slot_cta;
  cta_t [Rows-1:0] owner_row_cta;
  logic [Rows-1:0] owner_row_known;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_slot_cta <= '0;
      owner_row_cta <= '0;
      owner_row_known <= '0;
    end else if (warp_init_i.valid && warp_init_i.warp[6:5] == slice_t'(Slice)) begin
      owner_slot_cta[warp_init_i.warp[4:0]] <= warp_init_i.cta;
      for (int row = 0; row < Rows; row++) begin
        if (row >= int'(warp_init_i.row_base) && row < int'(warp_init_i.row_base) + int'(warp_init_i.row_count))
        begin
          owner_row_cta[row] <= warp_init_i.cta;
          owner_row_known[row] <= 1'b1;
        end
      end
    end
  end

  // A row is written only by a slot of its own CTA, or by a scrub of that row,
  // which keeps every good codeword. Rows not given to any warp since reset
  // have no owner to compare with.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_owner_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     bank_write[bank] && owner_row_known[bank_write_entry[bank].row]
                     |-> bank_write_entry[bank].cta == owner_slot_cta[bank_write_entry[bank].slot]
                         && owner_row_cta[bank_write_entry[bank].row] == bank_write_entry[bank].cta)
    else $error("gsc_regfile: slice %0d bank %0d row %0d written by slot %0d of CTA %0d, not its owner",
                Slice, bank, bank_write_entry[bank].row, bank_write_entry[bank].slot, bank_write_entry[bank].cta);
    assert property (@(posedge clk) disable iff (!rst_ni) bank_scrub[bank] |-> !bank_write[bank])
    else $error("gsc_regfile: slice %0d bank %0d scrub of row %0d met a queue write", Slice, bank,
                bank_scrub_row[bank]);
  end

  // Pipe writebacks known
  for (genvar port = 0; port < WqPorts - 1; port++) begin : g_pipe_check
    assert property (@(posedge clk) disable iff (!rst_ni) source[port].valid |-> !$isunknown(
        source[port]
    ))
    else $error("gsc_regfile: unknown pipe writeback on port %0d", port);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
