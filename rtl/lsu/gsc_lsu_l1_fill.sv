// L1 fill line buffers and the drain of completed fills
//
// Fill beats are kept in SECDED line buffers, one bank per beat, until the
// burst is complete. A completed fill is read once, checked, and then serves
// its MSHR's targets one per cycle, installing the line with the first. A
// fill with an uncorrectable word is sent back for its line instead.
module gsc_lsu_l1_fill
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    localparam int unsigned Ways = Cfg.l1_ways,
    localparam int unsigned WayBits = $clog2(Cfg.l1_ways),
    localparam int unsigned TargetBits = $clog2(TargetsPerMshr),
    localparam int unsigned TargetRowBits = $clog2(MshrCount * TargetsPerMshr)
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The response goes to the MSHR
    input  read_beat_t                     read_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic       [              1:0] beat_index_i,
    input  line_t                          entry_line_i,
    input  logic       [      WayBits-1:0] entry_way_i,
    input  logic                           entry_has_way_i,
    input  logic                           entry_no_install_i,
    input  logic                           entry_error_i,
    input  logic       [     TargetBits:0] entry_targets_i,
    input  logic                           is_load_i,
    input  logic       [         Ways-1:0] tag_match_i,
    input  logic                           dead_load_i,
    input  logic                           enqueue_write_i,
    input  line_t                          decide_line_i,
    input  logic                           inv_req_i,
    output mshr_t                          drain_mshr_o,
    output logic       [     TargetBits:0] drain_target_o,
    output logic                           drain_send_o,
    output logic                           drain_refetch_o,
    output logic                           drain_accept_o,
    output logic                           drain_last_o,
    output logic                           drain_idle_o,
    output logic       [    MshrCount-1:0] drain_busy_o,
    output logic       [    MshrCount-1:0] fill_checked_o,
    output line_t                          drain_line_o,
    output logic       [      WayBits-1:0] drain_way_o,
    output line_data_t                     line_data_o,
    output logic                           install_o,
    output logic                           install_cancel_o,
    output logic                           target_re_o,
    output logic       [TargetRowBits-1:0] target_raddr_o,
    output err_evt_t                       line_err_o
);

  localparam int unsigned BeatWords = AxiDataBits / WordBits;
  localparam int unsigned LineWords = LineBits / WordBits;
  localparam int unsigned LineWordBits = $clog2(LineWords);

  typedef enum logic [1:0] {
    DrainIdle,
    DrainCheck,
    DrainSend
  } drain_state_e;

  // Line buffers, one bank per beat
  logic  [BeatsPerLine-1:0]                              linebuf_we;
  logic  [   BeatWords-1:0][ CodeBits-1:0]               linebuf_wcode;
  logic  [BeatsPerLine-1:0][BeatWords-1:0][CodeBits-1:0] linebuf_rcode;
  logic                                                  linebuf_re;
  mshr_t                                                 linebuf_raddr;
  logic                                                  line_single;
  logic                                                  line_double;
  logic  [LineWordBits-1:0]                              line_word;
  logic  [             6:0]                              line_syndrome;

  gsc_lsu_ecc_enc #(
      .Words(BeatWords)
  ) u_linebuf_enc (
      .data_i(read_beat_i.data),
      .code_o(linebuf_wcode)
  );

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_linebuf
    assign linebuf_we[beat] = read_beat_i.valid && beat_index_i == 2'(beat);

    gsc_ram_1r1w #(
        .Depth(MshrCount),
        .Width(BeatWords * CodeBits)
    ) u_linebuf (
        .clk    (clk),
        .re_i   (linebuf_re),
        .raddr_i(linebuf_raddr),
        .rdata_o(linebuf_rcode[beat]),
        .we_i   (linebuf_we[beat]),
        .waddr_i(read_beat_i.id),
        .wdata_i(linebuf_wcode)
    );
  end

  // The buffer is read once per fill, and its output holds through the check
  // and send states, so both correct the same read
  gsc_lsu_ecc_dec #(
      .Words(LineWords)
  ) u_linebuf_dec (
      .code_i    (linebuf_rcode),
      .data_o    (line_data_o),
      .single_o  (line_single),
      .double_o  (line_double),
      .word_o    (line_word),
      .syndrome_o(line_syndrome)
  );

  // Drain of completed fills
  drain_state_e                    drain_state;
  logic                            drain_pending;
  mshr_t                           drain_head;
  logic                            drain_pop;
  mshr_t                           drain_mshr;
  logic         [    TargetBits:0] drain_target;
  logic                            drain_send;
  logic                            drain_first;
  logic                            drain_refetch;
  logic                            drain_accept;
  logic                            drain_last;
  logic                            drain_install;
  line_t                           drain_line;
  logic         [     WayBits-1:0] drain_way;
  logic                            drain_store_mark;
  logic                            check_single;
  logic                            check_double;
  logic                            check_refetch;
  logic         [LineWordBits-1:0] check_word;
  logic         [             6:0] check_syndrome;

  // Each MSHR completes once, so the queue never overflows
  /* verilator lint_off PINCONNECTEMPTY */
  gsc_fifo #(
      .T    (mshr_t),
      .Depth(MshrCount)
  ) u_drain_queue (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(read_beat_i.valid && read_beat_i.last),
      .push_ready_o(),
      .push_data_i (read_beat_i.id),
      .pop_valid_o (drain_pending),
      .pop_ready_i (drain_pop),
      .pop_data_o  (drain_head),
      .count_o     ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign drain_pop = drain_state == DrainIdle && drain_pending;
  assign drain_send = drain_state == DrainSend;
  // A fill with an uncorrectable word goes back to the read arbiter in the
  // first send cycle, with its targets untouched. The check of a failed read
  // is skipped, because only its response reaches the targets.
  assign drain_refetch = drain_send && drain_first && check_refetch;
  // The drain yields to any load whose tag matches, not only to a real hit,
  // which keeps the data parity check out of the install enable. A load with
  // a data parity error thus costs the drain one cycle.
  assign drain_accept = drain_send && !drain_refetch && !(is_load_i && tag_match_i != '0) &&
      !dead_load_i;
  assign drain_last = drain_target + 1'b1 == entry_targets_i;
  assign linebuf_re = drain_pop;
  assign linebuf_raddr = drain_head;
  assign target_re_o = drain_pop || (drain_accept && !drain_last);
  assign target_raddr_o = drain_pop ? {drain_head, TargetBits'(0)} :
      {drain_mshr, drain_target[TargetBits-1:0] + 1'b1};

  // A store or invalidate in the same cycle cancels the install. The line
  // and way of the draining MSHR are copied in the check state, so the store
  // test is one compare and the install address comes from flops.
  assign drain_store_mark = enqueue_write_i && decide_line_i == drain_line;
  assign drain_install = drain_accept && drain_target == '0 && entry_has_way_i &&
      !entry_no_install_i && !entry_error_i && !drain_store_mark &&
      !inv_req_i;
  assign install_o = drain_install;
  assign install_cancel_o = drain_accept && drain_target == '0 && entry_has_way_i && !drain_install;

  always_comb begin
    drain_busy_o = '0;
    if (drain_state != DrainIdle) drain_busy_o[drain_mshr] = 1'b1;
  end

  // A fill orders the line's later writes once it has passed its check
  always_comb begin
    fill_checked_o = '0;
    if (drain_send && drain_first && !drain_refetch) fill_checked_o[drain_mshr] = 1'b1;
  end

  // Drain state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_state  <= DrainIdle;
      drain_first  <= 1'b0;
      drain_mshr   <= '0;
      drain_target <= '0;
      drain_line   <= '0;
      drain_way    <= '0;
    end else begin
      drain_first <= 1'b0;
      if (drain_pop) begin
        drain_state  <= DrainCheck;
        drain_mshr   <= drain_head;
        drain_target <= '0;
      end else if (drain_state == DrainCheck) begin
        drain_state <= DrainSend;
        drain_first <= 1'b1;
        drain_line  <= entry_line_i;
        drain_way   <= entry_way_i;
      end else if (drain_refetch) begin
        drain_state <= DrainIdle;
      end else if (drain_accept) begin
        drain_target <= drain_target + 1'b1;
        if (drain_last) drain_state <= DrainIdle;
      end
    end
  end

  // Drain outputs
  assign drain_mshr_o = drain_mshr;
  assign drain_target_o = drain_target;
  assign drain_send_o = drain_send;
  assign drain_refetch_o = drain_refetch;
  assign drain_accept_o = drain_accept;
  assign drain_last_o = drain_last;
  assign drain_idle_o = drain_state == DrainIdle;
  assign drain_line_o = drain_line;
  assign drain_way_o = drain_way;

  // Line check register
  always_ff @(posedge clk) begin
    if (drain_state == DrainCheck) begin
      check_single   <= line_single;
      check_double   <= line_double;
      check_refetch  <= line_double && !entry_error_i;
      check_word     <= line_word;
      check_syndrome <= line_syndrome;
    end
  end

  // Line record
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      line_err_o <= '0;
    end else begin
      line_err_o <= '0;
      if (drain_send && drain_first && (check_single || check_double) && !entry_error_i) begin
        line_err_o.valid <= 1'b1;
        line_err_o.rec.cls <= check_double ? ErrLineUncorrected : ErrLineCorrected;
        line_err_o.rec.syndrome <= check_syndrome;
        line_err_o.rec.addr <= {drain_line, check_word, 2'b00};
      end
    end
  end

endmodule
