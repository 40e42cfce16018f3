// L1 tag and data arrays with the line state and parity record
//
// Every way of the addressed set is read each cycle, and the piece in
// decision compares its tag one cycle later. A line turns valid one cycle
// after its fill is written, and a piece that finds a parity error drops the
// line and leaves a record two cycles after its lookup.
module gsc_lsu_l1_array
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    localparam int unsigned Ways = Cfg.l1_ways,
    localparam int unsigned SetBits = $clog2(Cfg.l1_sets),
    localparam int unsigned WayBits = $clog2(Cfg.l1_ways)
) (
    input  logic                     clk,
    input  logic                     rst_ni,
    input  logic       [SetBits-1:0] read_set_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Store data stays with the write table
    input  piece_t                   decide_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     decide_live_i,
    input  logic                     is_store_i,
    input  logic                     stall_i,
    input  logic                     allocate_i,
    output logic       [   Ways-1:0] tag_match_o,
    output logic                     hit_o,
    output line_data_t               hit_data_o,
    output logic                     victim_any_o,
    output logic       [WayBits-1:0] victim_way_o,
    input  logic                     install_i,
    input  logic                     install_cancel_i,
    input  line_t                    install_line_i,
    input  logic       [WayBits-1:0] install_way_i,
    input  line_data_t               install_data_i,
    input  logic                     inv_req_i,
    output err_evt_t                 err_o,
    output islot_t                   parity_islot_o,
    input  warp_t                    parity_warp_i,
    input  pc_t                      parity_pc_i,
    input  smask_t                   parity_group_i
);

  localparam int unsigned Sets = Cfg.l1_sets;
  localparam int unsigned TagBits = LineAddrBits - SetBits;
  localparam int unsigned BeatWords = AxiDataBits / WordBits;
  localparam int unsigned DataRowBits = AxiDataBits + BeatWords;
  localparam int unsigned LineWords = LineBits / WordBits;
  localparam int unsigned LineWordBits = $clog2(LineWords);

  typedef logic [SetBits-1:0] set_t;
  typedef logic [WayBits-1:0] way_t;
  typedef logic [TagBits-1:0] tag_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Each helper takes one field of the line address
  function automatic set_t line_set(line_t line);
    return line[SetBits-1:0];
  endfunction

  function automatic tag_t line_tag(line_t line);
    return line[LineAddrBits-1:SetBits];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Word parity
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

  // Line state
  logic [ Sets-1:0][        Ways-1:0]                  line_valid;
  logic [ Sets-1:0][        Ways-1:0]                  line_reserved;
  way_t                                                victim_turn;
  logic                                                install_pending;
  set_t                                                install_pending_set;
  way_t                                                install_pending_way;

  // Arrays
  logic [ Ways-1:0][       TagBits:0]                  tag_rdata;
  logic                                                tag_we;
  set_t                                                tag_wset;
  way_t                                                tag_wway;
  logic [TagBits:0]                                    tag_wdata;
  logic [ Ways-1:0][BeatsPerLine-1:0][DataRowBits-1:0] data_rdata;
  set_t                                                install_set;

  assign install_set = line_set(install_line_i);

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
      .raddr_i(read_set_i),
      .rdata_o(tag_row_read),
      .we_i   (tag_we),
      .waddr_i(tag_wset),
      .wdata_i(tag_wrow)
  );

  assign tag_row = (tag_last_we && tag_last_set == line_set(
      decide_i.line
  )) ? tag_last_row : tag_row_read;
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
          .raddr_i(read_set_i),
          .rdata_o(data_rdata[way][beat]),
          .we_i   (install_i && install_way_i == way_t'(way)),
          .waddr_i(install_set),
          .wdata_i(beat_row(install_data_i[beat*AxiDataBits+:AxiDataBits]))
      );
    end
  end

  // Tag compare
  set_t                           decide_set;
  tag_t                           decide_tag;
  logic [Ways-1:0]                tag_match;
  logic [Ways-1:0]                tag_equal;
  logic [Ways-1:0]                tag_parity_error;
  logic [Ways-1:0]                data_parity_error;
  logic [Ways-1:0][LineWords-1:0] word_parity_error;
  logic [Ways-1:0]                hit_ways;
  way_t                           hit_way;
  logic                           parity_event;

  assign decide_set = line_set(decide_i.line);
  assign decide_tag = line_tag(decide_i.line);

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
    hit_o = hit_ways != '0;
    hit_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (hit_ways[way]) hit_way = way_t'(way);
    end
    for (int beat = 0; beat < BeatsPerLine; beat++) begin
      hit_data_o[beat*AxiDataBits+:AxiDataBits] = data_rdata[hit_way][beat][AxiDataBits-1:0];
    end
    parity_event = decide_live_i &&
        (tag_parity_error != '0 || (tag_match & ~tag_parity_error & data_parity_error) != '0);
  end

  assign tag_match_o = tag_match;

  // Victim select, empty ways first
  logic [Ways-1:0] victim_free;

  always_comb begin
    victim_free  = ~line_valid[decide_set] & ~line_reserved[decide_set];
    victim_any_o = line_reserved[decide_set] != '1;
    victim_way_o = victim_turn;
    for (int step = Ways - 1; step >= 0; step--) begin
      if (!line_reserved[decide_set][way_t'(victim_turn+way_t'(step))]) begin
        victim_way_o = way_t'(victim_turn + way_t'(step));
      end
    end
    for (int way = Ways - 1; way >= 0; way--) begin
      if (victim_free[way]) victim_way_o = way_t'(way);
    end
  end

  assign tag_we = allocate_i && victim_any_o;
  assign tag_wset = decide_set;
  assign tag_wway = victim_way_o;
  assign tag_wdata = {^decide_tag, decide_tag};

  // Line state update
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      line_valid <= '0;
      line_reserved <= '0;
      victim_turn <= '0;
      install_pending <= 1'b0;
      install_pending_set <= '0;
      install_pending_way <= '0;
    end else begin
      // The line turns valid one cycle after its data write, so a lookup that
      // sees it valid has read the new data.
      install_pending <= install_i;
      install_pending_set <= install_set;
      install_pending_way <= install_way_i;
      if (install_pending) begin
        line_valid[install_pending_set][install_pending_way] <= 1'b1;
        line_reserved[install_pending_set][install_pending_way] <= 1'b0;
      end
      if (install_cancel_i) begin
        line_reserved[install_set][install_way_i] <= 1'b0;
      end

      // Lookup decision
      if (decide_live_i && !stall_i) begin
        for (int way = 0; way < Ways; way++) begin
          if (tag_parity_error[way] || (tag_match[way] && data_parity_error[way]) ||
              (is_store_i && tag_equal[way])) begin
            line_valid[decide_set][way] <= 1'b0;
          end
        end
      end
      if (allocate_i) begin
        if (victim_any_o) begin
          line_valid[decide_set][victim_way_o] <= 1'b0;
          line_reserved[decide_set][victim_way_o] <= 1'b1;
          victim_turn <= victim_turn + 1'b1;
        end
      end

      // Invalidate all
      if (inv_req_i) begin
        line_valid <= '0;
      end
    end
  end

  // Parity record
  //
  // The record leaves two cycles after the lookup. The first cycle registers
  // the failing words of the matched way beside the piece, and the second
  // encodes the lowest word and takes the group and PC from the instruction
  // slot, which the piece keeps allocated until well after that.
  logic                      parity_valid;
  logic                      parity_tag;
  logic   [   LineWords-1:0] parity_words;
  line_t                     parity_line;
  islot_t                    parity_islot;
  cta_t                      parity_cta;
  lane_t                     parity_lane;
  logic   [   LineWords-1:0] matched_word_errors;
  logic   [LineWordBits-1:0] parity_word;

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
    else parity_valid <= parity_event && !stall_i;
  end

  always_ff @(posedge clk) begin
    if (decide_live_i) begin
      parity_tag   <= tag_parity_error != '0;
      parity_words <= matched_word_errors;
      parity_line  <= decide_i.line;
      parity_islot <= decide_i.islot;
      parity_cta   <= decide_i.cta;
      parity_lane  <= first_lane(decide_i.lanes);
    end
  end

  always_comb begin
    parity_word = '0;
    for (int word = LineWords - 1; word >= 0; word--) begin
      if (parity_words[word]) parity_word = LineWordBits'(word);
    end
  end

  assign parity_islot_o = parity_islot;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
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

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni)
      parity_valid && !parity_tag |-> parity_words != '0)
  else $error("gsc_lsu_l1_array: data parity record without a failing word");
`endif

endmodule
