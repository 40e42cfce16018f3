// One register-file bank, a single-port array of eight SECDED codewords per
// row. It executes the access granted by the collector's arbiter in the cycle
// after the grant. A partial write and a scrub are locked sequences, and the
// arbiter keeps the port free for their later cycles.
module gsc_rf_bank
  import gsc_pkg::*;
  import gsc_rf_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    localparam int unsigned Rows = Cfg.rf_rows
) (
    input  logic                 clk,
    input  logic                 rst_ni,
    input  rf_cmd_t              cmd_i,
    input  wq_entry_t            head_i,
    output logic                 pop_o,
    input  logic                 clear_i,
    input  logic      [Rows-1:0] clear_rows_i,
    input  cta_vec_t             cta_dead_i,
    output code_row_t            rd_data_o,
    output wb_t                  obs_o,
    output sb_clear_t            sb_clear_o,
    output logic                 write_o,
    output wq_entry_t            write_entry_o,
    output logic                 scrub_write_o,
    output row_t                 scrub_row_o,
    output logic                 rmw_busy_o,
    output slot_t                rmw_slot_o
);

  localparam int unsigned RowBits = $clog2(Rows);

  // A row not written since its clear reads as all-zero codewords, so
  // power-up contents never reach a consumer.
  logic [Rows-1:0] row_valid;
  logic stored_valid_q;

  logic ram_req;
  logic ram_we;
  row_t ram_addr;
  code_row_t ram_wdata;
  code_row_t ram_rdata;
  code_row_t stored_row;

  logic read_cmd;
  logic write_cmd;
  logic full_write;
  logic partial_start;
  logic scrub_start;
  logic scrub_commit;

  logic full_commit;
  logic rmw_commit;

  // Partial write hold
  logic rmw_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // The origin bit is only needed at the queue head
  wq_entry_t hold_q;
  /* verilator lint_on UNUSEDSIGNAL */
  code_row_t hold_code_q;

  // Scrub sequence
  logic scrub_read_q;
  logic scrub_write_q;
  row_t scrub_row_q;
  code_row_t scrub_raw_q;
  lanes_t scrub_data_q;
  lmask_t scrub_fix_q;

  lanes_t encode_data;
  code_row_t encode_code;
  lanes_t decode_data;
  lmask_t decode_single;
  /* verilator lint_off UNUSEDSIGNAL */
  // A scrub rewrites single-bit lanes only, so it needs neither output
  lmask_t decode_double;
  logic [Lanes-1:0][6:0] decode_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */

  // Commit observation
  wb_t obs_q;
  sb_clear_t sb_clear_q;

  // Command decode
  assign read_cmd = (cmd_i.op == RfRead);
  assign write_cmd = (cmd_i.op == RfWrite);
  assign scrub_start = (cmd_i.op == RfScrub);
  assign full_write = write_cmd & (&head_i.mask);
  assign partial_start = write_cmd & ~(&head_i.mask);
  // A row cleared for a new CTA since the scrub read it must keep reading
  // zero, so the rewrite needs the row's valid bit and no clear in its cycle.
  assign scrub_commit = scrub_write_q & (|scrub_fix_q) & row_valid[scrub_row_q[RowBits-1:0]]
                      & ~(clear_i & clear_rows_i[scrub_row_q[RowBits-1:0]]);
  assign pop_o = write_cmd;

  // Writes of a killed CTA are dropped at the array. The read of a partial
  // write still happens, so the lock timing is the same for every write.
  assign full_commit = full_write & ~cta_dead_i[head_i.cta];
  assign rmw_commit = rmw_q & ~cta_dead_i[hold_q.cta];

  // Lane codecs
  assign encode_data = scrub_write_q ? scrub_data_q : head_i.data;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    gsc_secded_enc u_enc (
        .data_i(encode_data[lane]),
        .code_o(encode_code[lane])
    );

    gsc_secded_dec u_dec (
        .code_i    (stored_row[lane]),
        .data_o    (decode_data[lane]),
        .single_o  (decode_single[lane]),
        .double_o  (decode_double[lane]),
        .syndrome_o(decode_syndrome[lane])
    );
  end

  // Array port
  always_comb begin
    ram_req = read_cmd | write_cmd | scrub_start | rmw_q | scrub_commit;
    ram_we  = full_commit | rmw_commit | scrub_commit;
    if (rmw_q) ram_addr = hold_q.row;
    else if (scrub_write_q) ram_addr = scrub_row_q;
    else if (write_cmd) ram_addr = head_i.row;
    else ram_addr = cmd_i.row;

    for (int lane = 0; lane < Lanes; lane++) begin
      if (rmw_q) ram_wdata[lane] = hold_q.mask[lane] ? hold_code_q[lane] : stored_row[lane];
      else if (scrub_write_q)
        ram_wdata[lane] = scrub_fix_q[lane] ? encode_code[lane] : scrub_raw_q[lane];
      else ram_wdata[lane] = encode_code[lane];
    end
  end

  gsc_ram_sp #(
      .Depth(Rows),
      .Width(Lanes * CodeBits)
  ) u_ram (
      .clk    (clk),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr[RowBits-1:0]),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  assign stored_row = stored_valid_q ? ram_rdata : '0;
  assign rd_data_o  = stored_row;

  // Valid map and read qualifier
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid <= '0;
      stored_valid_q <= 1'b0;
    end else begin
      if (ram_req && !ram_we) stored_valid_q <= row_valid[ram_addr[RowBits-1:0]];
      if (clear_i) row_valid <= row_valid & ~clear_rows_i;
      if (ram_we) row_valid[ram_addr[RowBits-1:0]] <= 1'b1;
    end
  end

  // Locked sequences
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_q <= 1'b0;
      scrub_read_q <= 1'b0;
      scrub_write_q <= 1'b0;
    end else begin
      rmw_q <= partial_start;
      scrub_read_q <= scrub_start;
      scrub_write_q <= scrub_read_q;
    end
  end

  // Sequence data
  always_ff @(posedge clk) begin
    if (partial_start) begin
      hold_q <= head_i;
      hold_code_q <= encode_code;
    end
    if (scrub_start) scrub_row_q <= cmd_i.row;
    if (scrub_read_q) begin
      scrub_raw_q  <= stored_row;
      scrub_data_q <= decode_data;
      scrub_fix_q  <= decode_single;
    end
  end

  // Commit observation
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      obs_q <= '0;
      sb_clear_q <= '0;
    end else begin
      obs_q.valid <= full_commit | rmw_commit;
      sb_clear_q.valid <= (full_write & head_i.sb_clear) | (rmw_q & hold_q.sb_clear);
      if (full_write || rmw_q) begin
        obs_q.slot <= rmw_q ? hold_q.slot : head_i.slot;
        obs_q.cta <= rmw_q ? hold_q.cta : head_i.cta;
        obs_q.rd <= rmw_q ? hold_q.rd : head_i.rd;
        obs_q.mask <= rmw_q ? hold_q.mask : head_i.mask;
        obs_q.data <= rmw_q ? hold_q.data : head_i.data;
        obs_q.sb_clear <= rmw_q ? hold_q.sb_clear : head_i.sb_clear;
        sb_clear_q.slot <= rmw_q ? hold_q.slot : head_i.slot;
        sb_clear_q.rd <= rmw_q ? hold_q.rd : head_i.rd;
      end
    end
  end

  assign obs_o = obs_q;
  assign sb_clear_o = sb_clear_q;

  // Writes for the ownership check
  assign write_o = full_commit | rmw_commit;
  assign write_entry_o = rmw_q ? hold_q : head_i;
  assign scrub_write_o = scrub_commit;
  assign scrub_row_o = scrub_row_q;

  // Slot presence
  assign rmw_busy_o = rmw_q;
  assign rmw_slot_o = hold_q.slot;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Assertions sample the reset synchronously on purpose
  assert property (@(posedge clk) disable iff (!rst_ni) (rmw_q || scrub_read_q || scrub_write_q)
                   |-> cmd_i.op == RfIdle)
  else $error("gsc_rf_bank: access granted into a locked sequence");
  assert property (@(posedge clk) disable iff (!rst_ni) write_cmd |-> !$isunknown(head_i))
  else $error("gsc_rf_bank: write of an unknown queue head");
  assert property (@(posedge clk) disable iff (!rst_ni) ram_we && scrub_write_q |->
                   row_valid[ram_addr[RowBits-1:0]] && !(clear_i && clear_rows_i[ram_addr[RowBits-1:0]]))
  else $error("gsc_rf_bank: scrub rewrote a cleared row");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
