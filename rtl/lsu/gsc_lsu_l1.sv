// L1 data cache: lookup pipeline, MSHRs, fill drain and write ordering
//
// Pieces enter in LSU order and are decided one per cycle, one cycle after
// the tag and data read, so every ordering decision is taken in age order.
// Loads hit, merge into an open MSHR or allocate one. Stores invalidate their
// line, mark its fills, and join the write table. A read waits for older
// writes of its line to be answered, and a write for older reads to return.
module gsc_lsu_l1
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg
) (
    input  logic                      clk,
    input  logic                      rst_ni,
    input  logic                      piece_valid_i,
    output logic                      piece_ready_o,
    input  piece_t                    piece_i,
    output delivery_t                 delivery_o,
    output lookup_t                   lookup_o,
    output store_done_t               store_done_o,
    output logic                      read_req_valid_o,
    input  logic                      read_req_ready_i,
    output read_req_t                 read_req_o,
    input  read_beat_t                read_beat_i,
    output logic                      write_req_valid_o,
    input  logic                      write_req_ready_i,
    output write_req_t                write_req_o,
    input  logic                      b_valid_i,
    input  logic        [        1:0] b_resp_i,
    output logic                      b_ready_o,
    input  logic                      inv_req_i,
    output logic                      inv_done_o,
    input  logic        [MaxCtas-1:0] killed_i,
    output err_evt_t                  err_o,
    output islot_t                    parity_islot_o,
    input  warp_t                     parity_warp_i,
    input  pc_t                       parity_pc_i,
    input  smask_t                    parity_group_i,
    output err_evt_t                  line_err_o,
    output err_evt_t                  target_err_o,
    output logic        [MaxCtas-1:0] target_kill_o,
    output wdata_check_t              wdata_check_o,
    output logic                      empty_o,
    output logic                      idle_o,
    output logic        [MaxCtas-1:0] cta_busy_o
);

  localparam int unsigned Sets = Cfg.l1_sets;
  localparam int unsigned Ways = Cfg.l1_ways;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned WayBits = $clog2(Ways);
  localparam int unsigned TagBits = LineAddrBits - SetBits;
  localparam int unsigned BeatWords = AxiDataBits / WordBits;
  localparam int unsigned DataRowBits = AxiDataBits + BeatWords;
  localparam int unsigned WriteEntries = 1 << $clog2(Cfg.max_writes + 16);
  localparam int unsigned TargetBits = $clog2(TargetsPerMshr);
  localparam int unsigned TargetRows = MshrCount * TargetsPerMshr;
  localparam int unsigned TargetRowBits = $clog2(TargetRows);
  localparam int unsigned LineWords = LineBits / WordBits;
  localparam int unsigned LineWordBits = $clog2(LineWords);

  typedef logic [SetBits-1:0] set_t;
  typedef logic [WayBits-1:0] way_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [WriteEntries-1:0] wmask_t;
  typedef logic [MshrCount-1:0] mmask_t;

  // The instruction slot and member slices of a target stay in flops beside
  // its row, with the CTA, so a row that fails its check still retires its
  // piece
  typedef struct packed {
    offsets_t offsets;
    gmask_t   lanes;
  } target_t;

  localparam int unsigned TargetWords = ($bits(target_t) + WordBits - 1) / WordBits;

  typedef logic [TargetRowBits-1:0] trow_t;

  typedef enum logic [1:0] {
    DrainIdle,
    DrainCheck,
    DrainSend
  } drain_state_e;

  /* verilator lint_off UNUSEDSIGNAL */
  // Each helper takes one field of the line address
  function automatic set_t line_set(line_t line);
    return line[SetBits-1:0];
  endfunction

  function automatic tag_t line_tag(line_t line);
    return line[LineAddrBits-1:SetBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [DataRowBits-1:0] beat_row(logic [AxiDataBits-1:0] beat);
    logic [BeatWords-1:0] parity;
    for (int word = 0; word < BeatWords; word++) parity[word] = ^beat[word*WordBits+:WordBits];
    return {parity, beat};
  endfunction

  function automatic logic [BeatWords-1:0] beat_parity_errors(logic [DataRowBits-1:0] row);
    logic [BeatWords-1:0] errors;
    for (int word = 0; word < BeatWords; word++) begin
      errors[word] = (^row[word*WordBits+:WordBits]) != row[AxiDataBits+word];
    end
    return errors;
  endfunction

  // Cache state
  logic   [     Sets-1:0][    Ways-1:0] line_valid;
  logic   [     Sets-1:0][    Ways-1:0] line_reserved;
  way_t                                 victim_turn;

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

  // Lookup pipeline registers
  logic                                 lookup_valid;
  piece_t                               lookup;
  logic                                 decide_valid;
  piece_t                               decide;
  logic                                 stall;
  set_t                                 read_set;

  logic                                 decide_wait;
  logic                                 decide_live;
  logic                                 hold;

  // A stalled piece re-reads its set in the next cycle and is decided again
  // one cycle later, which keeps the decision out of the array address path.
  assign hold = stall || decide_wait;
  assign decide_live = decide_valid && !decide_wait;
  assign piece_ready_o = !lookup_valid || !hold;
  assign read_set = decide_wait ? line_set(decide.line) : line_set(lookup.line);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid <= 1'b0;
      decide_valid <= 1'b0;
    end else if (!hold) begin
      lookup_valid <= piece_valid_i;
      decide_valid <= lookup_valid;
    end else if (!lookup_valid) begin
      lookup_valid <= piece_valid_i;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) decide_wait <= 1'b0;
    else decide_wait <= stall;
  end

  always_ff @(posedge clk) begin
    if (piece_valid_i && piece_ready_o) lookup <= piece_i;
    if (!hold) decide <= lookup;
  end

  // Tag and data arrays
  logic       [ Ways-1:0][       TagBits:0]                  tag_rdata;
  logic                                                      tag_we;
  set_t                                                      tag_wset;
  way_t                                                      tag_wway;
  logic       [TagBits:0]                                    tag_wdata;
  logic       [ Ways-1:0][BeatsPerLine-1:0][DataRowBits-1:0] data_rdata;
  logic                                                      install_we;
  set_t                                                      install_set;
  way_t                                                      install_way;
  line_data_t                                                install_data;

  // The tags of all ways share one RAM row, so an allocation writes back the
  // whole row with the other ways as the lookup read them. The row written
  // in the cycle of that read is not in the read data, so it is forwarded.
  logic [Ways-1:0][TagBits:0] tag_row;
  logic [Ways-1:0][TagBits:0] tag_row_read;
  logic [Ways-1:0][TagBits:0] tag_wrow;
  logic                       tag_last_we;
  set_t                       tag_last_set;
  logic [Ways-1:0][TagBits:0] tag_last_row;

  gsc_ram_1r1w #(
      .Depth(Sets),
      .Width(Ways * (TagBits + 1))
  ) u_tags (
      .clk    (clk),
      .re_i   (1'b1),
      .raddr_i(read_set),
      .rdata_o(tag_row_read),
      .we_i   (tag_we),
      .waddr_i(tag_wset),
      .wdata_i(tag_wrow)
  );

  assign tag_row = (tag_last_we && tag_last_set == line_set(decide.line)) ? tag_last_row :
      tag_row_read;
  assign tag_rdata = tag_row;

  always_comb begin
    tag_wrow = tag_row;
    tag_wrow[tag_wway] = tag_wdata;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) tag_last_we <= 1'b0;
    else tag_last_we <= tag_we;
  end

  always_ff @(posedge clk) begin
    if (tag_we) begin
      tag_last_set <= tag_wset;
      tag_last_row <= tag_wrow;
    end
  end

  for (genvar way = 0; way < Ways; way++) begin : g_way
    for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_beat
      gsc_ram_1r1w #(
          .Depth(Sets),
          .Width(DataRowBits)
      ) u_data (
          .clk    (clk),
          .re_i   (1'b1),
          .raddr_i(read_set),
          .rdata_o(data_rdata[way][beat]),
          .we_i   (install_we && install_way == way_t'(way)),
          .waddr_i(install_set),
          .wdata_i(beat_row(install_data[beat*AxiDataBits+:AxiDataBits]))
      );
    end
  end

  // Lookup decision
  set_t                  decide_set;
  tag_t                  decide_tag;
  logic       [Ways-1:0] tag_match;
  logic       [Ways-1:0] tag_equal;
  mmask_t                fill_checked;
  mmask_t                drain_busy;
  wmask_t                write_done_now;
  logic       [Ways-1:0] tag_parity_error;
  logic       [Ways-1:0] data_parity_error;
  logic       [Ways-1:0] hit_ways;
  logic                  hit;
  way_t                  hit_way;
  logic                  parity_event;
  line_data_t            hit_data;
  logic                  is_load;
  logic                  is_store;
  mmask_t                line_mshrs;
  mmask_t                merge_candidates;
  logic                  merge_any;
  mshr_t                 merge_index;
  logic                  merge_full;
  logic       [TargetBits:0] merge_count;
  logic                  free_any;
  mshr_t                 free_index;
  wmask_t                line_writes;
  logic                  allocate;
  logic                  merge;
  logic                  enqueue_write;
  logic       [Ways-1:0] victim_free;
  logic                  victim_any;
  way_t                  victim_way;
  logic                  write_full;
  mmask_t                store_marks;

  assign decide_set = line_set(decide.line);
  assign decide_tag = line_tag(decide.line);
  // A load piece of a killed CTA returns at once with no data, so it opens
  // no MSHR and sends no read after the kill
  logic decide_dead;
  logic dead_load;

  assign decide_dead = killed_i[decide.cta];
  assign dead_load = decide_live && !decide.store && decide_dead;
  assign is_load = decide_live && !decide.store && !decide_dead;
  assign is_store = decide_live && decide.store;

  logic [Ways-1:0][LineWords-1:0] word_parity_error;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      tag_match[way] = line_valid[decide_set][way] && tag_rdata[way][TagBits-1:0] == decide_tag;
      // A store also drops a way whose fill is still being installed
      tag_equal[way] = (line_valid[decide_set][way] || line_reserved[decide_set][way]) &&
          tag_rdata[way][TagBits-1:0] == decide_tag;
      tag_parity_error[way] = line_valid[decide_set][way] && (^tag_rdata[way]);
      for (int beat = 0; beat < BeatsPerLine; beat++) begin
        word_parity_error[way][beat*BeatWords+:BeatWords] =
            beat_parity_errors(data_rdata[way][beat]);
      end
      data_parity_error[way] = word_parity_error[way] != '0;
    end
    hit_ways = tag_match & ~tag_parity_error & ~data_parity_error;
    hit = hit_ways != '0;
    hit_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (hit_ways[way]) hit_way = way_t'(way);
    end
    for (int beat = 0; beat < BeatsPerLine; beat++) begin
      hit_data[beat*AxiDataBits+:AxiDataBits] = data_rdata[hit_way][beat][AxiDataBits-1:0];
    end
    parity_event = decide_live &&
        (tag_parity_error != '0 || (tag_match & ~tag_parity_error & data_parity_error) != '0);
  end

  always_comb begin
    for (int mshr = 0; mshr < MshrCount; mshr++) begin
      line_mshrs[mshr] = mshr_valid[mshr] && mshr_line[mshr] == decide.line;
    end
    // A draining MSHR takes no merge, and one that goes back for its line
    // takes merges again
    merge_candidates = line_mshrs & ~mshr_no_merge & ~mshr_data_done & ~drain_busy;
    merge_any = merge_candidates != '0;
    // At most one candidate exists, so its index, target count and full test
    // are OR-ed together rather than picked by priority
    merge_index = '0;
    merge_count = '0;
    merge_full  = 1'b0;
    for (int mshr = 0; mshr < MshrCount; mshr++) begin
      if (merge_candidates[mshr]) begin
        merge_index = merge_index | mshr_t'(mshr);
        merge_count = merge_count | mshr_targets[mshr];
      end
    end
    merge_full = merge_count == (TargetBits + 1)'(TargetsPerMshr);
    free_any   = mshr_valid != '1;
    free_index = '0;
    for (int mshr = MshrCount - 1; mshr >= 0; mshr--) begin
      if (!mshr_valid[mshr]) free_index = mshr_t'(mshr);
    end
  end

  always_comb begin
    stall = 1'b0;
    if (is_load && !hit) stall = merge_any ? merge_full : !free_any;
    if (is_store) stall = write_full;
  end

  assign allocate = is_load && !hit && !stall && !merge_any;
  assign merge = is_load && !hit && !stall && merge_any;
  // A store stalls only on a full table, so the load's hit test stays off the enqueue
  assign enqueue_write = is_store && !write_full;
  assign store_marks = enqueue_write ? line_mshrs : '0;

  // Victim: an empty way, else any way without a fill in flight
  always_comb begin
    victim_free = ~line_valid[decide_set] & ~line_reserved[decide_set];
    victim_any  = line_reserved[decide_set] != '1;
    victim_way  = victim_turn;
    for (int step = Ways - 1; step >= 0; step--) begin
      if (!line_reserved[decide_set][way_t'(victim_turn+way_t'(step))]) begin
        victim_way = way_t'(victim_turn + way_t'(step));
      end
    end
    for (int way = Ways - 1; way >= 0; way--) begin
      if (victim_free[way]) victim_way = way_t'(way);
    end
  end

  assign tag_we = allocate && victim_any;
  assign tag_wset = decide_set;
  assign tag_wway = victim_way;
  assign tag_wdata = {^decide_tag, decide_tag};

  // Targets
  target_t                                         target_wdata;
  logic                                            target_we;
  trow_t                                           target_waddr;
  trow_t                                           target_raddr;
  logic                                            target_re;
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

  assign target_we = allocate || merge;
  assign target_waddr = merge_any ? {merge_index, merge_count[TargetBits-1:0]} :
      {free_index, TargetBits'(0)};
  assign target_wdata = '{lanes: decide.lanes, offsets: decide.offsets};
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
      .re_i   (target_re),
      .raddr_i(target_raddr),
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

  // Slot and CTA beside each row, read with the row
  always_ff @(posedge clk) begin
    if (target_we) begin
      target_islot[target_waddr] <= decide.islot;
      target_cta[target_waddr] <= decide.cta;
      target_members[target_waddr] <= lane_members(decide.lanes);
    end
    if (target_re) target_row <= target_raddr;
  end

  // Fill line buffers, one bank per beat
  logic       [BeatsPerLine-1:0]                              linebuf_we;
  logic       [   BeatWords-1:0][ CodeBits-1:0]               linebuf_wcode;
  logic       [BeatsPerLine-1:0][BeatWords-1:0][CodeBits-1:0] linebuf_rcode;
  logic                                                       linebuf_re;
  mshr_t                                                      linebuf_raddr;
  logic       [             1:0]                              beat_index;
  line_data_t                                                 line_data;
  logic                                                       line_single;
  logic                                                       line_double;
  logic       [LineWordBits-1:0]                              line_word;
  logic       [             6:0]                              line_syndrome;

  assign beat_index = mshr_beats[read_beat_i.id];

  gsc_lsu_ecc_enc #(
      .Words(BeatWords)
  ) u_linebuf_enc (
      .data_i(read_beat_i.data),
      .code_o(linebuf_wcode)
  );

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_linebuf
    assign linebuf_we[beat] = read_beat_i.valid && beat_index == 2'(beat);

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
      .data_o    (line_data),
      .single_o  (line_single),
      .double_o  (line_double),
      .word_o    (line_word),
      .syndrome_o(line_syndrome)
  );

  // Drain of completed fills
  drain_state_e                drain_state;
  logic                        drain_pending;
  mshr_t                       drain_head;
  logic                        drain_pop;
  mshr_t                       drain_mshr;
  logic         [TargetBits:0] drain_target;
  logic                        drain_send;
  logic                        drain_first;
  logic                        drain_refetch;
  logic                        drain_accept;
  logic                        drain_last;
  logic                        drain_install;
  logic                        install_pending;
  line_t                       drain_line;
  way_t                        drain_way;
  logic                        drain_store_mark;
  set_t                        install_pending_set;
  way_t                        install_pending_way;
  logic                        check_single;
  logic                        check_double;
  logic                        check_refetch;
  logic [LineWordBits-1:0]     check_word;
  logic [             6:0]     check_syndrome;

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
  assign drain_accept = drain_send && !drain_refetch && !(is_load && tag_match != '0) &&
      !dead_load;
  assign drain_last = drain_target + 1'b1 == mshr_targets[drain_mshr];
  assign linebuf_re = drain_pop;
  assign linebuf_raddr = drain_head;
  assign target_re = drain_pop || (drain_accept && !drain_last);
  assign target_raddr = drain_pop ? {drain_head, TargetBits'(0)} :
      {drain_mshr, drain_target[TargetBits-1:0] + 1'b1};

  // A store or invalidate in the same cycle cancels the install. The line
  // and way of the draining MSHR are copied in the check state, so the store
  // test is one compare and the install address comes from flops.
  assign drain_store_mark = enqueue_write && decide.line == drain_line;
  assign drain_install = drain_accept && drain_target == '0 && mshr_has_way[drain_mshr] &&
      !mshr_no_install[drain_mshr] && !mshr_error[drain_mshr] && !drain_store_mark &&
      !inv_req_i;
  assign install_we = drain_install;
  assign install_set = line_set(drain_line);
  assign install_way = drain_way;
  assign install_data = line_data;

  always_comb begin
    drain_busy = '0;
    if (drain_state != DrainIdle) drain_busy[drain_mshr] = 1'b1;
  end

  // A fill orders the line's later writes once it has passed its check
  always_comb begin
    fill_checked = '0;
    if (drain_send && drain_first && !drain_refetch) fill_checked[drain_mshr] = 1'b1;
  end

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
        drain_line  <= mshr_line[drain_mshr];
        drain_way   <= mshr_way[drain_mshr];
      end else if (drain_refetch) begin
        drain_state <= DrainIdle;
      end else if (drain_accept) begin
        drain_target <= drain_target + 1'b1;
        if (drain_last) drain_state <= DrainIdle;
      end
    end
  end

  // Line check, registered in the check state
  always_ff @(posedge clk) begin
    if (drain_state == DrainCheck) begin
      check_single   <= line_single;
      check_double   <= line_double;
      check_refetch  <= line_double && !mshr_error[drain_mshr];
      check_word     <= line_word;
      check_syndrome <= line_syndrome;
    end
  end

  // Delivery to the load return
  always_comb begin
    delivery_o = '0;
    if ((is_load && hit) || dead_load) begin
      delivery_o.valid = 1'b1;
      delivery_o.islot = decide.islot;
      delivery_o.lanes = decide.lanes;
      delivery_o.offsets = decide.offsets;
      delivery_o.line = decide.line;
      delivery_o.data = hit_data;
    end else if (drain_accept) begin
      delivery_o.valid = 1'b1;
      delivery_o.islot = target_islot[target_row];
      delivery_o.lanes = target_double ? member_lanes(target_members[target_row]) :
          target_rdata.lanes;
      delivery_o.offsets = target_rdata.offsets;
      delivery_o.line = drain_line;
      delivery_o.data = line_data;
      delivery_o.error = mshr_error[drain_mshr];
      delivery_o.lost = target_double;
      delivery_o.resp = mshr_resp[drain_mshr];
    end
  end

  // First lookup of each load piece. A piece that stalls counts as a miss,
  // and its later decisions are not reported. A killed CTA's piece counts as
  // a hit.
  logic decide_again;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) decide_again <= 1'b0;
    else if (!hold) decide_again <= 1'b0;
    else if (stall) decide_again <= 1'b1;
  end

  assign lookup_o = '{
          valid: (is_load || dead_load) && !decide_again,
          last: decide.last,
          miss: is_load && (!hit || stall),
          islot: decide.islot,
          lanes: decide.lanes
      };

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

  always_ff @(posedge clk) begin
    if (read_load) read_req_o <= '{id: axi_id_t'(read_index), line: read_line};
  end

  // Write table
  logic write_empty;

  gsc_lsu_write #(
      .Cfg(Cfg)
  ) u_write (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .enqueue_i        (enqueue_write),
      .piece_i          (decide),
      .read_wait_i      (line_mshrs & ~mshr_data_done & ~fill_checked),
      .full_o           (write_full),
      .lookup_line_i    (decide.line),
      .line_writes_o    (line_writes),
      .done_now_o       (write_done_now),
      .fill_done_i      (fill_checked),
      .write_req_valid_o(write_req_valid_o),
      .write_req_ready_i(write_req_ready_i),
      .write_req_o      (write_req_o),
      .b_valid_i        (b_valid_i),
      .b_resp_i         (b_resp_i),
      .b_ready_o        (b_ready_o),
      .store_done_o     (store_done_o),
      .killed_i         (killed_i),
      .wdata_check_o    (wdata_check_o),
      .empty_o          (write_empty)
  );

  // Next write-wait sets. The first free MSHR takes the set of the piece in
  // decision in every cycle, and the registered idle flags spare the read
  // arbiter a reduction of each set.
  wmask_t [MshrCount-1:0] write_wait_next;

  always_comb begin
    for (int mshr = 0; mshr < MshrCount; mshr++) begin
      write_wait_next[mshr] = mshr_write_wait[mshr] & ~write_done_now;
    end
    if (free_any) write_wait_next[free_index] = line_writes & ~write_done_now;
  end

  // MSHR and line state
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
      line_valid <= '0;
      line_reserved <= '0;
      victim_turn <= '0;
      install_pending <= 1'b0;
      install_pending_set <= '0;
      install_pending_way <= '0;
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
      if (drain_refetch) mshr_sent[drain_mshr] <= 1'b0;
      if (fill_checked != '0) mshr_data_done[drain_mshr] <= 1'b1;

      for (int mshr = 0; mshr < MshrCount; mshr++) begin
        mshr_write_wait[mshr] <= write_wait_next[mshr];
        mshr_write_idle[mshr] <= write_wait_next[mshr] == '0;
      end

      // The line turns valid one cycle after its data write, so a lookup that
      // sees it valid has read the new data.
      install_pending <= drain_install;
      install_pending_set <= install_set;
      install_pending_way <= install_way;
      if (install_pending) begin
        line_valid[install_pending_set][install_pending_way] <= 1'b1;
        line_reserved[install_pending_set][install_pending_way] <= 1'b0;
      end
      if (drain_accept && drain_target == '0 && mshr_has_way[drain_mshr] && !drain_install) begin
        line_reserved[install_set][install_way] <= 1'b0;
      end
      if (drain_accept && drain_last) begin
        mshr_valid[drain_mshr]   <= 1'b0;
        mshr_targets[drain_mshr] <= '0;
      end

      // Lookup decision
      if (decide_live && !stall) begin
        for (int way = 0; way < Ways; way++) begin
          if (tag_parity_error[way] || (tag_match[way] && data_parity_error[way]) ||
              (is_store && tag_equal[way])) begin
            line_valid[decide_set][way] <= 1'b0;
          end
        end
      end
      // The fields of the first free MSHR are loaded in every cycle and mean
      // nothing until its valid bit rises. Only the valid bit, the target
      // count and the victim wait for the late allocate, which keeps that
      // signal off the enables of the wide fields.
      if (free_any) begin
        mshr_line[free_index] <= decide.line;
        mshr_way[free_index] <= victim_way;
        mshr_has_way[free_index] <= victim_any;
        mshr_no_install[free_index] <= 1'b0;
        mshr_no_merge[free_index] <= 1'b0;
        mshr_sent[free_index] <= 1'b0;
        mshr_data_done[free_index] <= 1'b0;
        mshr_error[free_index] <= 1'b0;
        mshr_resp[free_index] <= AxiOkay;
        mshr_beats[free_index] <= '0;
      end
      if (allocate) begin
        mshr_valid[free_index] <= 1'b1;
        mshr_targets[free_index] <= 1;
        if (victim_any) begin
          line_valid[decide_set][victim_way] <= 1'b0;
          line_reserved[decide_set][victim_way] <= 1'b1;
          victim_turn <= victim_turn + 1'b1;
        end
      end
      if (merge) mshr_targets[merge_index] <= merge_count + 1'b1;
      for (int mshr = 0; mshr < MshrCount; mshr++) begin
        if (store_marks[mshr]) begin
          mshr_no_install[mshr] <= 1'b1;
          mshr_no_merge[mshr]   <= 1'b1;
        end
      end

      // Invalidate all
      if (inv_req_i) begin
        line_valid <= '0;
        mshr_no_install <= '1;
        mshr_no_merge <= '1;
      end
    end
  end

  // Line and target records. A target row that fails its check kills the
  // target's CTA, unless it is dead already.
  cta_t row_cta;
  logic row_dead;

  assign row_cta  = target_cta[target_row];
  assign row_dead = killed_i[row_cta];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      line_err_o    <= '0;
      target_err_o  <= '0;
      target_kill_o <= '0;
    end else begin
      line_err_o <= '0;
      if (drain_send && drain_first && (check_single || check_double) && !mshr_error[drain_mshr])
      begin
        line_err_o.valid <= 1'b1;
        line_err_o.rec.cls <= check_double ? ErrLineUncorrected : ErrLineCorrected;
        line_err_o.rec.syndrome <= check_syndrome;
        line_err_o.rec.addr <= {drain_line, check_word, 2'b00};
      end
      target_err_o  <= '0;
      target_kill_o <= '0;
      if (drain_accept && (target_single || (target_double && !row_dead))) begin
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

  // Parity record
  //
  // The record leaves two cycles after the lookup. The first cycle registers
  // the failing words of the matched way beside the piece, and the second
  // encodes the lowest word and takes the group and PC from the instruction
  // slot, which the piece keeps allocated until well after that.
  logic                    parity_valid;
  logic                    parity_tag;
  logic [   LineWords-1:0] parity_words;
  line_t                   parity_line;
  islot_t                  parity_islot;
  cta_t                    parity_cta;
  lane_t                   parity_lane;
  logic [   LineWords-1:0] matched_word_errors;
  logic [LineWordBits-1:0] parity_word;

  always_comb begin
    matched_word_errors = '0;
    for (int way = 0; way < Ways; way++) begin
      if (tag_match[way] && !tag_parity_error[way]) begin
        matched_word_errors = matched_word_errors | word_parity_error[way];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) parity_valid <= 1'b0;
    else parity_valid <= parity_event && !stall;
  end

  always_ff @(posedge clk) begin
    if (decide_live) begin
      parity_tag   <= tag_parity_error != '0;
      parity_words <= matched_word_errors;
      parity_line  <= decide.line;
      parity_islot <= decide.islot;
      parity_cta   <= decide.cta;
      parity_lane  <= first_lane(decide.lanes);
    end
  end

  always_comb begin
    parity_word = '0;
    for (int word = LineWords - 1; word >= 0; word--) begin
      if (parity_words[word]) parity_word = LineWordBits'(word);
    end
  end

  assign parity_islot_o = parity_islot;

  // Invalidate handshake and parity record
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_done_o <= 1'b0;
      err_o <= '0;
    end else begin
      inv_done_o <= inv_req_i;
      err_o <= '0;
      if (parity_valid) begin
        err_o.valid <= 1'b1;
        err_o.rec.cls <= ErrL1Parity;
        err_o.rec.warp <= parity_warp_i;
        err_o.rec.cta <= parity_cta;
        err_o.rec.lane <= group_lane(parity_group_i, parity_lane);
        err_o.rec.syndrome <= parity_tag ? 7'd0 : 7'(parity_word) + 7'd1;
        err_o.rec.pc <= parity_pc_i;
        err_o.rec.addr <= {parity_line, 7'd0};
      end
    end
  end

  // Occupancy
  always_comb begin
    cta_busy_o = '0;
    if (lookup_valid) cta_busy_o[lookup.cta] = 1'b1;
    if (decide_valid) cta_busy_o[decide.cta] = 1'b1;
  end

  assign empty_o = !lookup_valid && !decide_valid;
  assign idle_o  = empty_o && mshr_valid == '0 && write_empty && drain_state == DrainIdle;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni)
      read_beat_i.valid |-> mshr_valid[read_beat_i.id] && mshr_sent[read_beat_i.id] &&
      !mshr_data_done[read_beat_i.id])
  else $error("gsc_lsu_l1: read data for an idle MSHR");
  assert property (@(posedge clk) disable iff (!rst_ni)
      read_beat_i.valid && read_beat_i.last |-> mshr_beats[read_beat_i.id] == 2'd3)
  else $error("gsc_lsu_l1: fill burst of the wrong length");
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(merge_candidates))
  else $error("gsc_lsu_l1: two open MSHRs for one line");
  assert property (@(posedge clk) disable iff (!rst_ni)
      drain_refetch |-> mshr_valid[drain_mshr] && drain_target == '0)
  else $error("gsc_lsu_l1: refetch of a fill that has served a target");
  assert property (@(posedge clk) disable iff (!rst_ni) read_load |-> !(drain_busy[read_index]))
  else $error("gsc_lsu_l1: read sent for a draining MSHR");
  assert property (@(posedge clk) disable iff (!rst_ni)
      drain_send |-> mshr_valid[drain_mshr] && drain_line == mshr_line[drain_mshr] &&
      drain_way == mshr_way[drain_mshr])
  else $error("gsc_lsu_l1: draining line or way out of step with its MSHR");
  assert property (@(posedge clk) disable iff (!rst_ni)
      read_req_valid_o && !read_req_ready_i |=> read_req_valid_o && $stable(
      read_req_o
  ))
  else $error("gsc_lsu_l1: read request withdrawn");
  assert property (@(posedge clk) disable iff (!rst_ni)
      parity_valid && !parity_tag |-> parity_words != '0)
  else $error("gsc_lsu_l1: data parity record without a failing word");
`endif

endmodule
