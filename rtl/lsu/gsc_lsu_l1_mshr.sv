// L1 miss status registers, their target rows and the read requests
//
// A load that misses opens the first free MSHR, and later loads of the line
// merge into it up to its last target row. Each target row is kept in a
// SECDED RAM, and the row's slot and CTA stay in flops beside it. An MSHR
// sends its read once the older writes of its line have been answered.
module gsc_lsu_l1_mshr
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    localparam int unsigned WayBits = $clog2(Cfg.l1_ways),
    localparam int unsigned WriteEntries = 1 << $clog2(Cfg.max_writes + 16),
    localparam int unsigned TargetBits = $clog2(TargetsPerMshr),
    localparam int unsigned TargetRowBits = $clog2(MshrCount * TargetsPerMshr)
) (
    input  logic                           clk,
    input  logic                           rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Store data stays with the write table
    input  piece_t                         decide_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           allocate_i,
    input  logic                           merge_i,
    input  logic       [    MshrCount-1:0] store_marks_i,
    input  logic                           victim_any_i,
    input  logic       [      WayBits-1:0] victim_way_i,
    output logic       [    MshrCount-1:0] line_mshrs_o,
    output logic                           merge_any_o,
    output logic                           merge_full_o,
    output logic                           free_any_o,
    output logic       [    MshrCount-1:0] mshr_valid_o,
    output logic       [    MshrCount-1:0] mshr_data_done_o,
    input  logic       [ WriteEntries-1:0] line_writes_i,
    input  logic       [ WriteEntries-1:0] write_done_now_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The fill data goes to the line buffers
    input  read_beat_t                     read_beat_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       [              1:0] beat_index_o,
    output logic                           read_req_valid_o,
    input  logic                           read_req_ready_i,
    output read_req_t                      read_req_o,
    input  logic       [    MshrCount-1:0] drain_busy_i,
    input  mshr_t                          drain_mshr_i,
    input  logic                           drain_refetch_i,
    input  logic                           drain_accept_i,
    input  logic                           drain_last_i,
    input  logic       [    MshrCount-1:0] fill_checked_i,
    output line_t                          entry_line_o,
    output logic       [      WayBits-1:0] entry_way_o,
    output logic                           entry_has_way_o,
    output logic                           entry_no_install_o,
    output logic                           entry_error_o,
    output logic       [              1:0] entry_resp_o,
    output logic       [     TargetBits:0] entry_targets_o,
    input  logic                           target_re_i,
    input  logic       [TargetRowBits-1:0] target_raddr_i,
    output islot_t                         target_islot_o,
    output gmask_t                         target_lanes_o,
    output offsets_t                       target_offsets_o,
    output logic                           target_lost_o,
    input  logic                           inv_req_i,
    input  logic       [      MaxCtas-1:0] killed_i,
    output err_evt_t                       target_err_o,
    output logic       [      MaxCtas-1:0] target_kill_o
);

  localparam int unsigned TargetRows = MshrCount * TargetsPerMshr;

  typedef logic [WayBits-1:0] way_t;
  typedef logic [WriteEntries-1:0] wmask_t;
  typedef logic [MshrCount-1:0] mmask_t;
  typedef logic [TargetRowBits-1:0] trow_t;

  // The instruction slot and member slices of a target stay in flops beside
  // its row, with the CTA, so a row that fails its check still retires its
  // piece
  typedef struct packed {
    offsets_t offsets;
    gmask_t   lanes;
  } target_t;

  localparam int unsigned TargetWords = ($bits(target_t) + WordBits - 1) / WordBits;

  // MSHR state
  mmask_t                               mshr_valid;
  line_t  [MshrCount-1:0]               mshr_line;
  way_t   [MshrCount-1:0]               mshr_way;
  mmask_t                               mshr_has_way;
  mmask_t                               mshr_no_install;
  mmask_t                               mshr_no_merge;
  mmask_t                               mshr_sent;
  mmask_t                               mshr_data_done;
  mmask_t                               mshr_error;
  logic   [MshrCount-1:0][         1:0] mshr_resp;
  logic   [MshrCount-1:0][         1:0] mshr_beats;
  logic   [MshrCount-1:0][TargetBits:0] mshr_targets;
  wmask_t [MshrCount-1:0]               mshr_write_wait;
  mmask_t                               mshr_write_idle;

  assign mshr_valid_o = mshr_valid;
  assign mshr_data_done_o = mshr_data_done;
  assign beat_index_o = mshr_beats[read_beat_i.id];

  // Draining MSHR
  assign entry_line_o = mshr_line[drain_mshr_i];
  assign entry_way_o = mshr_way[drain_mshr_i];
  assign entry_has_way_o = mshr_has_way[drain_mshr_i];
  assign entry_no_install_o = mshr_no_install[drain_mshr_i];
  assign entry_error_o = mshr_error[drain_mshr_i];
  assign entry_resp_o = mshr_resp[drain_mshr_i];
  assign entry_targets_o = mshr_targets[drain_mshr_i];

  // Merge and free search
  mmask_t                line_mshrs;
  mmask_t                merge_candidates;
  logic                  merge_any;
  mshr_t                 merge_index;
  logic   [TargetBits:0] merge_count;
  logic                  free_any;
  mshr_t                 free_index;

  always_comb begin
    for (int mshr = 0; mshr < MshrCount; mshr++) begin
      line_mshrs[mshr] = mshr_valid[mshr] && mshr_line[mshr] == decide_i.line;
    end
    // A draining MSHR takes no merge, and one that goes back for its line
    // takes merges again
    merge_candidates = line_mshrs & ~mshr_no_merge & ~mshr_data_done & ~drain_busy_i;
    merge_any = merge_candidates != '0;
    // At most one candidate exists, so its index, target count and full test
    // are OR-ed together rather than picked by priority
    merge_index = '0;
    merge_count = '0;
    merge_full_o = 1'b0;
    for (int mshr = 0; mshr < MshrCount; mshr++) begin
      if (merge_candidates[mshr]) begin
        merge_index = merge_index | mshr_t'(mshr);
        merge_count = merge_count | mshr_targets[mshr];
      end
    end
    merge_full_o = merge_count == (TargetBits + 1)'(TargetsPerMshr);
    free_any = mshr_valid != '1;
    free_index = '0;
    for (int mshr = MshrCount - 1; mshr >= 0; mshr--) begin
      if (!mshr_valid[mshr]) free_index = mshr_t'(mshr);
    end
  end

  assign line_mshrs_o = line_mshrs;
  assign merge_any_o  = merge_any;
  assign free_any_o   = free_any;

  // Target rows
  target_t                                         target_wdata;
  logic                                            target_we;
  trow_t                                           target_waddr;
  logic    [        TargetWords-1:0][WordBits-1:0] target_wwords;
  logic    [        TargetWords-1:0][CodeBits-1:0] target_wcode;
  logic    [        TargetWords-1:0][CodeBits-1:0] target_rcode;
  logic    [        TargetWords-1:0][WordBits-1:0] target_rwords;
  target_t                                         target_rdata;
  logic                                            target_single;
  logic                                            target_double;
  logic    [$clog2(TargetWords)-1:0]               target_word;
  logic    [                    6:0]               target_syndrome;
  islot_t  [         TargetRows-1:0]               target_islot;
  cta_t    [         TargetRows-1:0]               target_cta;
  smask_t  [         TargetRows-1:0]               target_members;
  trow_t                                           target_row;

  assign target_we = allocate_i || merge_i;
  assign target_waddr = merge_any ? {merge_index, merge_count[TargetBits-1:0]} :
      {free_index, TargetBits'(0)};
  assign target_wdata = '{lanes: decide_i.lanes, offsets: decide_i.offsets};
  assign target_wwords = (TargetWords * WordBits)'(target_wdata);

  gsc_lsu_ecc_enc #(
      .Words(TargetWords)
  ) u_target_enc (
      .data_i(target_wwords),
      .code_o(target_wcode)
  );

  gsc_ram_1r1w #(
      .Depth(TargetRows),
      .Width(TargetWords * CodeBits)
  ) u_targets (
      .clk    (clk),
      .re_i   (target_re_i),
      .raddr_i(target_raddr_i),
      .rdata_o(target_rcode),
      .we_i   (target_we),
      .waddr_i(target_waddr),
      .wdata_i(target_wcode)
  );

  gsc_lsu_ecc_dec #(
      .Words(TargetWords)
  ) u_target_dec (
      .code_i    (target_rcode),
      .data_o    (target_rwords),
      .single_o  (target_single),
      .double_o  (target_double),
      .word_o    (target_word),
      .syndrome_o(target_syndrome)
  );

  assign target_rdata = target_t'(target_rwords);

  // Slot and CTA beside each row
  always_ff @(posedge clk) begin
    if (target_we) begin
      target_islot[target_waddr] <= decide_i.islot;
      target_cta[target_waddr] <= decide_i.cta;
      target_members[target_waddr] <= lane_members(decide_i.lanes);
    end
    if (target_re_i) target_row <= target_raddr_i;
  end

  // Target of the fill in delivery
  assign target_islot_o = target_islot[target_row];
  assign target_lanes_o = target_double ? member_lanes(
      target_members[target_row]
  ) : target_rdata.lanes;
  assign target_offsets_o = target_rdata.offsets;
  assign target_lost_o = target_double;

  // Read requests
  mmask_t read_ready;
  mmask_t read_grant;
  logic   read_any;
  mshr_t  read_index;
  line_t  read_line;
  logic   read_load;

  always_comb begin
    for (int mshr = 0; mshr < MshrCount; mshr++) begin
      read_ready[mshr] = mshr_valid[mshr] && !mshr_sent[mshr] && mshr_write_idle[mshr];
    end
    // The grant is one-hot, so the index and line are OR-ed from it
    read_index = '0;
    read_line  = '0;
    for (int mshr = 0; mshr < MshrCount; mshr++) begin
      if (read_grant[mshr]) begin
        read_index = read_index | mshr_t'(mshr);
        read_line  = read_line | mshr_line[mshr];
      end
    end
  end

  assign read_load = read_any && (!read_req_valid_o || read_req_ready_i);

  gsc_rr_arb #(
      .N(MshrCount)
  ) u_read_arb (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .req_i    (read_ready),
      .advance_i(read_load),
      .gnt_o    (read_grant),
      .valid_o  (read_any)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_req_valid_o <= 1'b0;
    end else if (read_load) begin
      read_req_valid_o <= 1'b1;
    end else if (read_req_ready_i) begin
      read_req_valid_o <= 1'b0;
    end
  end

  // Read request payload
  always_ff @(posedge clk) begin
    if (read_load) read_req_o <= '{id: axi_id_t'(read_index), line: read_line};
  end

  // Next write-wait sets
  //
  // The first free MSHR takes the set of the piece in decision in every
  // cycle, and the registered idle flags spare the read arbiter a reduction of
  // each set.
  wmask_t [MshrCount-1:0] write_wait_next;

  always_comb begin
    for (int mshr = 0; mshr < MshrCount; mshr++) begin
      write_wait_next[mshr] = mshr_write_wait[mshr] & ~write_done_now_i;
    end
    if (free_any) write_wait_next[free_index] = line_writes_i & ~write_done_now_i;
  end

  // MSHR state update
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_valid <= '0;
      mshr_has_way <= '0;
      mshr_no_install <= '0;
      mshr_no_merge <= '0;
      mshr_sent <= '0;
      mshr_data_done <= '0;
      mshr_error <= '0;
      mshr_resp <= '0;
      mshr_beats <= '0;
      mshr_targets <= '0;
      for (int mshr = 0; mshr < MshrCount; mshr++) mshr_write_wait[mshr] <= '0;
      mshr_write_idle <= '1;
    end else begin
      // Fill beats
      if (read_beat_i.valid) begin
        mshr_beats[read_beat_i.id] <= mshr_beats[read_beat_i.id] + 1'b1;
        if (axi_error(read_beat_i.resp) && !mshr_error[read_beat_i.id]) begin
          mshr_error[read_beat_i.id] <= 1'b1;
          mshr_resp[read_beat_i.id]  <= read_beat_i.resp;
        end
      end

      if (read_load) mshr_sent[read_index] <= 1'b1;
      if (drain_refetch_i) mshr_sent[drain_mshr_i] <= 1'b0;
      if (fill_checked_i != '0) mshr_data_done[drain_mshr_i] <= 1'b1;

      for (int mshr = 0; mshr < MshrCount; mshr++) begin
        mshr_write_wait[mshr] <= write_wait_next[mshr];
        mshr_write_idle[mshr] <= write_wait_next[mshr] == '0;
      end

      if (drain_accept_i && drain_last_i) begin
        mshr_valid[drain_mshr_i]   <= 1'b0;
        mshr_targets[drain_mshr_i] <= '0;
      end

      // The fields of the first free MSHR are loaded in every cycle and mean
      // nothing until its valid bit rises. Only the valid bit, the target
      // count and the victim wait for the late allocate, which keeps that
      // signal off the enables of the wide fields.
      if (free_any) begin
        mshr_line[free_index] <= decide_i.line;
        mshr_way[free_index] <= victim_way_i;
        mshr_has_way[free_index] <= victim_any_i;
        mshr_no_install[free_index] <= 1'b0;
        mshr_no_merge[free_index] <= 1'b0;
        mshr_sent[free_index] <= 1'b0;
        mshr_data_done[free_index] <= 1'b0;
        mshr_error[free_index] <= 1'b0;
        mshr_resp[free_index] <= AxiOkay;
        mshr_beats[free_index] <= '0;
      end
      if (allocate_i) begin
        mshr_valid[free_index]   <= 1'b1;
        mshr_targets[free_index] <= 1;
      end
      if (merge_i) mshr_targets[merge_index] <= merge_count + 1'b1;
      for (int mshr = 0; mshr < MshrCount; mshr++) begin
        if (store_marks_i[mshr]) begin
          mshr_no_install[mshr] <= 1'b1;
          mshr_no_merge[mshr]   <= 1'b1;
        end
      end

      // Invalidate all
      if (inv_req_i) begin
        mshr_no_install <= '1;
        mshr_no_merge   <= '1;
      end
    end
  end

  // Target record and kill
  cta_t row_cta;
  logic row_dead;

  assign row_cta  = target_cta[target_row];
  assign row_dead = killed_i[row_cta];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      target_err_o  <= '0;
      target_kill_o <= '0;
    end else begin
      target_err_o  <= '0;
      target_kill_o <= '0;
      if (drain_accept_i && (target_single || (target_double && !row_dead))) begin
        target_err_o.valid <= 1'b1;
        target_err_o.irq <= target_double;
        target_err_o.rec.cls <= target_double ? ErrTargetUncorrected : ErrTargetCorrected;
        target_err_o.rec.cta <= row_cta;
        target_err_o.rec.syndrome <= target_syndrome;
        target_err_o.rec.addr <= addr_t'({target_word, target_row});
        if (target_double) target_kill_o[row_cta] <= 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni)
      read_beat_i.valid |-> mshr_valid[read_beat_i.id] && mshr_sent[read_beat_i.id] &&
      !mshr_data_done[read_beat_i.id])
  else $error("gsc_lsu_l1_mshr: read data for an idle MSHR");
  assert property (@(posedge clk) disable iff (!rst_ni)
      read_beat_i.valid && read_beat_i.last |-> mshr_beats[read_beat_i.id] == 2'd3)
  else $error("gsc_lsu_l1_mshr: fill burst of the wrong length");
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(merge_candidates))
  else $error("gsc_lsu_l1_mshr: two open MSHRs for one line");
  assert property (@(posedge clk) disable iff (!rst_ni) read_load |-> !(drain_busy_i[read_index]))
  else $error("gsc_lsu_l1_mshr: read sent for a draining MSHR");
  assert property (@(posedge clk) disable iff (!rst_ni)
      read_req_valid_o && !read_req_ready_i |=> read_req_valid_o && $stable(
      read_req_o
  ))
  else $error("gsc_lsu_l1_mshr: read request withdrawn");
`endif

endmodule
