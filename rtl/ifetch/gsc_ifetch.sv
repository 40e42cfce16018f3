// Instruction fetch with a 4-way I-cache, parity and four line-fill slots.
// Two lookups run per cycle, one per data bank (bank = pc[4]), each checking
// the flop tags a stage after the select and the data parity a stage later.
// A missing warp parks until a fill completes while other warps go on.
module gsc_ifetch #(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset as their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input  gsc_pkg::fetch_ctx_t [gsc_pkg::MaxWarps-1:0] ctx_i,
    input  gsc_pkg::warp_vec_t                          ibuf_empty_i,
    output gsc_pkg::fetch_pkt_t                         fetch_o,
    output gsc_pkg::fetch_pkt_t                         fetch_odd_o,

    input logic                quiesce_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Fetch keeps no CTA state, because decode drops pairs of killed warps
    input gsc_pkg::kill_t      kill_i,
    // Only the warp of an init matters here
    input gsc_pkg::warp_init_t warp_init_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input  logic inv_req_i,
    output logic inv_done_o,

    output gsc_pkg::ifill_req_t fill_req_o,
    input  logic                fill_ready_i,
    input  gsc_pkg::ifill_rsp_t fill_rsp_i,

    output gsc_pkg::fetch_err_t err_o,
    output logic                busy_o
);

  import gsc_pkg::*;

  localparam int unsigned Sets = Cfg.icache_sets;
  localparam int unsigned Ways = Cfg.icache_ways;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned WayBits = $clog2(Ways);
  localparam int unsigned OffsetBits = $clog2(LineBytes);
  localparam int unsigned TagBits = 32 - SetBits - OffsetBits;
  localparam int unsigned LineBits = 32 - OffsetBits;
  localparam int unsigned BlocksPerBank = LineBytes / 32;
  localparam int unsigned BlockBits = $clog2(BlocksPerBank);
  localparam int unsigned BankDepth = Sets * Ways * BlocksPerBank;
  localparam int unsigned BankAddrBits = $clog2(BankDepth);
  localparam int unsigned BankWidth = 2 * 64 + 2;
  localparam int unsigned Fills = 4;
  localparam int unsigned Lanes2 = 2;

  typedef logic [SetBits-1:0] set_t;
  typedef logic [WayBits-1:0] way_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [LineBits-1:0] line_t;
  typedef logic [1:0] fill_id_t;

  typedef struct packed {
    tag_t       tag;
    logic [1:0] resp;
    logic       parity;
  } tag_entry_t;

  typedef struct packed {
    logic       valid;
    warp_t      warp;
    fetch_ctx_t ctx;
    logic       hit;
    way_t       way;
    logic [1:0] resp;
  } lookup_t;

  typedef struct packed {
    logic       valid;
    logic       sent;
    logic       done;
    logic       cancel;
    line_t      line;
    way_t       way;
    logic [1:0] resp;
  } fill_slot_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Address helpers
  function automatic set_t set_of(pc_t pc);
    return pc[OffsetBits+:SetBits];
  endfunction

  function automatic tag_t tag_of(pc_t pc);
    return pc[31-:TagBits];
  endfunction

  function automatic line_t line_of(pc_t pc);
    return pc[31-:LineBits];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Tag parity
  function automatic logic tag_parity(tag_t tag, logic [1:0] resp);
    return ^{tag, resp};
  endfunction

  // Fill response, first error kept
  function automatic logic [1:0] fill_resp(logic [1:0] held, logic [1:0] beat);
    return (beat != AxiOkay && held == AxiOkay) ? beat : held;
  endfunction

  // Cache and pipeline state
  logic [Ways-1:0] tag_valid_q[Sets];
  tag_entry_t tag_q[Sets][Ways];
  way_t victim_q[Sets];

  fill_slot_t fill_q[Fills];
  ifill_req_t req_q;
  ifill_rsp_t rsp_q;

  warp_vec_t inflight_q;
  warp_vec_t waiting_q;

  lookup_t s1_q[Lanes2];
  lookup_t s2_q[Lanes2];
  lookup_t s3_q[Lanes2];
  lookup_t s1_d[Lanes2];
  lookup_t s2_d[Lanes2];
  fetch_pkt_t out_q[Lanes2];
  fetch_pkt_t out_d[Lanes2];

  logic [BankWidth-1:0] bank_rdata[Lanes2];

  warp_vec_t warp_used;

  // Warps present in this configuration
  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      warp_used[w] = ((w / MaxSlots) < Cfg.num_slices) && ((w % MaxSlots) < Cfg.warps_per_slice);
    end
  end

  assign fetch_o = out_q[0];
  assign fetch_odd_o = out_q[1];

  // Select, one context per bank
  warp_vec_t eligible;
  warp_vec_t lane_request[Lanes2];
  warp_vec_t lane_grant  [Lanes2];

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      eligible[w] = warp_used[w] && ctx_i[w].valid && ibuf_empty_i[w] && !inflight_q[w] &&
          !waiting_q[w] && !quiesce_i && !inv_req_i;
      lane_request[0][w] = eligible[w] && !ctx_i[w].pc[4];
      lane_request[1][w] = eligible[w] && ctx_i[w].pc[4];
    end
  end

  for (genvar lane = 0; lane < Lanes2; lane++) begin : g_select
    gsc_rr_arb #(
        .N(MaxWarps)
    ) u_arb (
        .clk      (clk),
        .rst_ni   (rst_ni),
        .req_i    (lane_request[lane]),
        .advance_i(1'b1),
        .gnt_o    (lane_grant[lane]),
        /* verilator lint_off PINCONNECTEMPTY */
        .valid_o  ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    always_comb begin
      s1_d[lane] = '0;
      for (int w = 0; w < MaxWarps; w++) begin
        if (lane_grant[lane][w]) begin
          s1_d[lane].warp = s1_d[lane].warp | warp_t'(w);
          s1_d[lane].ctx  = fetch_ctx_t'(s1_d[lane].ctx | ctx_i[w]);
        end
      end
      s1_d[lane].valid = (lane_request[lane] != '0);
    end
  end

  // Tag check
  logic [Ways-1:0] tag_error[Lanes2];

  for (genvar lane = 0; lane < Lanes2; lane++) begin : g_tag
    set_t set;
    logic [Ways-1:0] match;

    assign set = set_of(s1_q[lane].ctx.pc);

    always_comb begin
      s2_d[lane] = s1_q[lane];
      s2_d[lane].hit = 1'b0;
      s2_d[lane].way = '0;
      s2_d[lane].resp = '0;
      for (int way = 0; way < Ways; way++) begin
        tag_error[lane][way] = s1_q[lane].valid && tag_valid_q[set][way] &&
            tag_parity(tag_q[set][way].tag, tag_q[set][way].resp) != tag_q[set][way].parity;
        match[way] = s1_q[lane].valid && tag_valid_q[set][way] && !tag_error[lane][way] &&
            tag_q[set][way].tag == tag_of(s1_q[lane].ctx.pc);
      end
      for (int way = Ways - 1; way >= 0; way--) begin
        if (match[way]) begin
          s2_d[lane].hit  = 1'b1;
          s2_d[lane].way  = way_t'(way);
          s2_d[lane].resp = tag_q[set][way].resp;
        end
      end
    end
  end

  // Miss handling, one per cycle
  logic [Lanes2-1:0] miss;
  logic miss_lane;
  logic miss_valid;
  line_t miss_line;
  logic [Fills-1:0] fill_match;
  logic [Fills-1:0] fill_free;
  fill_id_t free_id;
  logic allocate;
  logic fill_finished;

  always_comb begin
    for (int lane = 0; lane < Lanes2; lane++) miss[lane] = s2_q[lane].valid && !s2_q[lane].hit;
    miss_lane  = !miss[0];
    miss_valid = miss != '0;
    miss_line  = line_of(s2_q[miss_lane].ctx.pc);
    free_id    = '0;
    for (int f = 0; f < Fills; f++) begin
      fill_match[f] = fill_q[f].valid && !fill_q[f].cancel && fill_q[f].line == miss_line;
      fill_free[f]  = !fill_q[f].valid;
    end
    for (int f = Fills - 1; f >= 0; f--) begin
      if (fill_free[f]) free_id = fill_id_t'(f);
    end
    allocate = miss_valid && fill_match == '0 && fill_free != '0 && !quiesce_i && !inv_req_i;
    fill_finished = 1'b0;
    for (int f = 0; f < Fills; f++) fill_finished |= fill_q[f].valid && fill_q[f].done;
  end

  // Data banks
  logic [BankAddrBits-1:0] write_addr;
  logic [BankWidth-1:0] write_data[Lanes2];
  logic write_enable;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the line, way and error of the responding slot matter here
  fill_slot_t rsp_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  // We read the slot of the beat at fill_rsp_i a cycle ahead, so the tag and
  // bank writes do not wait for the slot select. A fill keeps its line and
  // way from its allocation until it is done.
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the line, way, error and cancel of the slot matter here
  fill_slot_t beat_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  line_t rsp_line_q;
  way_t rsp_way_q;

  assign beat_slot = fill_q[fill_rsp_i.id];

  always_ff @(posedge clk) begin
    rsp_line_q <= beat_slot.line;
    rsp_way_q  <= beat_slot.way;
  end

  // We decode the set and way and build the tag entry from the last beat at
  // fill_rsp_i, and write it a cycle later with rsp_q. At the write, the decode
  // and the parity would sit in front of all 128 entries and miss the clock.
  logic [1:0] slot_resp;
  logic [1:0] entry_resp;
  tag_t entry_tag;
  tag_entry_t tag_entry_d;
  tag_entry_t tag_entry_q;
  logic [Sets-1:0][Ways-1:0] tag_write_d;
  logic [Sets-1:0][Ways-1:0] tag_write_q;

  // An error beat in rsp_q reaches the slot at the coming edge, so we take it
  // here as the slot's response at the write.
  always_comb begin
    slot_resp = beat_slot.resp;
    if (rsp_q.valid && rsp_q.id == fill_rsp_i.id) slot_resp = fill_resp(beat_slot.resp, rsp_q.resp);
    entry_resp  = (fill_rsp_i.resp != AxiOkay) ? fill_rsp_i.resp : slot_resp;
    entry_tag   = tag_of({beat_slot.line, 7'd0});
    tag_entry_d = '{tag: entry_tag, resp: entry_resp, parity: tag_parity(entry_tag, entry_resp)};
  end

  // A fill cancelled by now or by this cycle's invalidate installs nothing.
  always_comb begin
    for (int set = 0; set < Sets; set++) begin
      for (int way = 0; way < Ways; way++) begin
        tag_write_d[set][way] = fill_rsp_i.valid && fill_rsp_i.last && !beat_slot.cancel &&
            !inv_req_i && set_of({beat_slot.line, 7'd0}) == set_t'(set) &&
            beat_slot.way == way_t'(way);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_write_q <= '0;
    end else begin
      tag_write_q <= tag_write_d;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_rsp_i.valid && fill_rsp_i.last) begin
      tag_entry_q <= tag_entry_d;
    end
  end

  always_comb begin
    rsp_slot      = fill_q[rsp_q.id];
    rsp_slot.line = rsp_line_q;
    rsp_slot.way  = rsp_way_q;
  end

  assign write_enable = rsp_q.valid;
  assign write_addr = {set_of({rsp_slot.line, 7'd0}), rsp_slot.way, rsp_q.beat[BlockBits-1:0]};

  for (genvar lane = 0; lane < Lanes2; lane++) begin : g_bank
    logic [127:0] block;
    logic [BankAddrBits-1:0] read_addr;

    assign block = rsp_q.data[lane*128+:128];
    assign write_data[lane] = {^block[127:64], ^block[63:0], block};
    assign read_addr = {set_of(s2_q[lane].ctx.pc), s2_q[lane].way, s2_q[lane].ctx.pc[5+:BlockBits]};

    gsc_ram_1r1w #(
        .Depth(BankDepth),
        .Width(BankWidth)
    ) u_ram (
        .clk    (clk),
        .re_i   (s2_q[lane].valid && s2_q[lane].hit && s2_q[lane].resp == AxiOkay),
        .raddr_i(read_addr),
        .rdata_o(bank_rdata[lane]),
        .we_i   (write_enable),
        .waddr_i(write_addr),
        .wdata_i(write_data[lane])
    );
  end

  // Parity check and output
  logic [Lanes2-1:0] data_error;
  logic [Lanes2-1:0] data_error_high;

  for (genvar lane = 0; lane < Lanes2; lane++) begin : g_out
    logic odd;
    logic [1:0] bad;
    assign odd = s3_q[lane].ctx.pc[3];

    always_comb begin
      bad[0] = ^bank_rdata[lane][63:0] != bank_rdata[lane][128];
      bad[1] = ^bank_rdata[lane][127:64] != bank_rdata[lane][129];
      data_error[lane] = s3_q[lane].valid && s3_q[lane].resp == AxiOkay &&
          (bad[1] || (bad[0] && !odd));
      data_error_high[lane] = !(bad[0] && !odd);

      out_d[lane] = '0;
      out_d[lane].valid = s3_q[lane].valid && !data_error[lane] && !inv_req_i;
      out_d[lane].warp = s3_q[lane].warp;
      out_d[lane].split = s3_q[lane].ctx.split;
      out_d[lane].pc = s3_q[lane].ctx.pc;
      out_d[lane].mask = s3_q[lane].ctx.mask;
      out_d[lane].width = s3_q[lane].ctx.width;
      out_d[lane].stop_valid = s3_q[lane].ctx.stop_valid;
      out_d[lane].stop_pc = s3_q[lane].ctx.stop_pc;
      out_d[lane].lsplit = s3_q[lane].ctx.lsplit;
      if (s3_q[lane].resp != AxiOkay) begin
        out_d[lane].fault = 1'b1;
        out_d[lane].resp  = s3_q[lane].resp;
        out_d[lane].count = 2'd1;
      end else if (odd) begin
        out_d[lane].count = 2'd1;
        out_d[lane].instr[0] = bank_rdata[lane][127:64];
      end else begin
        out_d[lane].count = 2'd2;
        out_d[lane].instr = bank_rdata[lane][127:0];
      end
    end
  end

  // Pipeline and warp state
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < Lanes2; lane++) begin
        s1_q[lane]  <= '0;
        s2_q[lane]  <= '0;
        s3_q[lane]  <= '0;
        out_q[lane] <= '0;
      end
    end else begin
      for (int lane = 0; lane < Lanes2; lane++) begin
        s1_q[lane] <= s1_d[lane];
        s2_q[lane] <= s2_d[lane];
        s3_q[lane] <= s2_q[lane];
        s3_q[lane].valid <= s2_q[lane].valid && s2_q[lane].hit;
        out_q[lane] <= out_d[lane];
        if (inv_req_i) begin
          s1_q[lane].valid <= 1'b0;
          s2_q[lane].valid <= 1'b0;
          s3_q[lane].valid <= 1'b0;
        end
      end
    end
  end

  // A warp stays in flight until decode has seen its pair, so ibuf_empty_i is
  // already low when it becomes selectable again.
  warp_vec_t inflight_d;
  warp_vec_t waiting_d;

  always_comb begin
    inflight_d = inflight_q;
    waiting_d  = waiting_q;

    for (int lane = 0; lane < Lanes2; lane++) begin
      if (s1_d[lane].valid) inflight_d[s1_d[lane].warp] = 1'b1;
      if (out_q[lane].valid) inflight_d[out_q[lane].warp] = 1'b0;
      if (data_error[lane]) inflight_d[s3_q[lane].warp] = 1'b0;
      if (miss[lane]) inflight_d[s2_q[lane].warp] = 1'b0;
    end

    if (miss_valid && (fill_match != '0 || allocate || (fill_free == '0 && !quiesce_i))) begin
      waiting_d[s2_q[miss_lane].warp] = 1'b1;
    end

    // Wake on a finished fill
    if (fill_finished) waiting_d = '0;

    // Placement clears the wait
    if (warp_init_i.valid) waiting_d[warp_init_i.warp] = 1'b0;

    if (inv_req_i) begin
      for (int lane = 0; lane < Lanes2; lane++) begin
        if (s1_q[lane].valid) inflight_d[s1_q[lane].warp] = 1'b0;
        if (s2_q[lane].valid) inflight_d[s2_q[lane].warp] = 1'b0;
        if (s3_q[lane].valid) inflight_d[s3_q[lane].warp] = 1'b0;
      end
    end
  end

  // Warp state registers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
      waiting_q  <= '0;
    end else begin
      inflight_q <= inflight_d;
      waiting_q  <= waiting_d;
    end
  end

  // Tags, victims and fill slots
  set_t miss_set;
  logic [Fills-1:0] unsent;
  fill_id_t unsent_id;

  logic [Ways-1:0] way_filling;
  way_t victim;

  assign miss_set = set_of(s2_q[miss_lane].ctx.pc);

  // Victim choice skips ways that an older fill of the same set still writes,
  // because its late beats would land on the new line. With a fill slot free
  // at most three ways are taken, so one is always left.
  always_comb begin
    way_filling = '0;
    for (int f = 0; f < Fills; f++) begin
      if (fill_q[f].valid && set_of({fill_q[f].line, 7'd0}) == miss_set) begin
        way_filling[fill_q[f].way] = 1'b1;
      end
    end
    victim = victim_q[miss_set];
    for (int step = Ways - 1; step >= 0; step--) begin
      if (!way_filling[way_t'(victim_q[miss_set]+way_t'(step))]) begin
        victim = way_t'(victim_q[miss_set] + way_t'(step));
      end
    end
  end

  // First unsent fill slot
  always_comb begin
    unsent_id = '0;
    for (int f = 0; f < Fills; f++) unsent[f] = fill_q[f].valid && !fill_q[f].sent;
    for (int f = Fills - 1; f >= 0; f--) begin
      if (unsent[f]) unsent_id = fill_id_t'(f);
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int set = 0; set < Sets; set++) begin
        tag_valid_q[set] <= '0;
        victim_q[set] <= '0;
      end
      for (int f = 0; f < Fills; f++) fill_q[f] <= '0;
      req_q <= '0;
      rsp_q <= '0;
    end else begin
      rsp_q <= fill_rsp_i;

      // Drop bad and faulted lines
      for (int lane = 0; lane < Lanes2; lane++) begin
        for (int way = 0; way < Ways; way++) begin
          if (tag_error[lane][way]) tag_valid_q[set_of(s1_q[lane].ctx.pc)][way] <= 1'b0;
        end
        if (s2_q[lane].valid && s2_q[lane].hit && s2_q[lane].resp != AxiOkay) begin
          tag_valid_q[set_of(s2_q[lane].ctx.pc)][s2_q[lane].way] <= 1'b0;
        end
        if (data_error[lane]) tag_valid_q[set_of(s3_q[lane].ctx.pc)][s3_q[lane].way] <= 1'b0;
      end

      // A finished fill leaves one cycle after install. A miss that looked up
      // the old tags then still finds the slot and waits instead of refilling.
      for (int f = 0; f < Fills; f++) begin
        if (fill_q[f].valid && fill_q[f].done) fill_q[f].valid <= 1'b0;
      end

      // New fill
      if (allocate) begin
        fill_q[free_id] <= '{
            valid: 1'b1,
            sent: 1'b0,
            done: 1'b0,
            cancel: 1'b0,
            line: miss_line,
            way: victim,
            resp: AxiOkay
        };
        tag_valid_q[miss_set][victim] <= 1'b0;
        victim_q[miss_set] <= victim + 1'b1;
      end

      // Fill request
      if (!req_q.valid || fill_ready_i) begin
        req_q.valid <= unsent != '0;
        req_q.id <= unsent_id;
        req_q.addr <= {fill_q[unsent_id].line, 7'd0};
        if (unsent != '0) fill_q[unsent_id].sent <= 1'b1;
      end

      // Fill data
      if (rsp_q.valid) begin
        fill_q[rsp_q.id].resp <= fill_resp(rsp_slot.resp, rsp_q.resp);
        if (rsp_q.last) fill_q[rsp_q.id].done <= 1'b1;
      end

      // Install
      for (int set = 0; set < Sets; set++) begin
        for (int way = 0; way < Ways; way++) begin
          if (tag_write_q[set][way]) tag_valid_q[set][way] <= 1'b1;
        end
      end

      // Invalidate
      if (inv_req_i) begin
        for (int set = 0; set < Sets; set++) tag_valid_q[set] <= '0;
        for (int f = 0; f < Fills; f++) fill_q[f].cancel <= 1'b1;
      end
    end
  end

  // Tag payload, not reset
  always_ff @(posedge clk) begin
    for (int set = 0; set < Sets; set++) begin
      for (int way = 0; way < Ways; way++) begin
        if (tag_write_q[set][way]) tag_q[set][way] <= tag_entry_q;
      end
    end
  end

  assign fill_req_o = req_q;

  // Busy
  always_comb begin
    busy_o = req_q.valid;
    for (int f = 0; f < Fills; f++) busy_o |= fill_q[f].valid;
  end

  // Parity records, invalidate handshake
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
      inv_done_o <= 1'b0;
    end else begin
      inv_done_o <= inv_req_i;
      err_o <= '0;
      for (int lane = 0; lane < Lanes2; lane++) begin
        // Tag error record
        if (tag_error[lane] != '0) begin
          err_o[lane].valid <= 1'b1;
          err_o[lane].rec.cls <= ErrIcacheParity;
          err_o[lane].rec.warp <= s1_q[lane].warp;
          err_o[lane].rec.pc <= s1_q[lane].ctx.pc;
          err_o[lane].rec.addr <= {line_of(s1_q[lane].ctx.pc), OffsetBits'(0)};
        end
        // Data error record
        if (data_error[lane]) begin
          err_o[Lanes2+lane].valid <= 1'b1;
          err_o[Lanes2+lane].rec.cls <= ErrIcacheParity;
          err_o[Lanes2+lane].rec.warp <= s3_q[lane].warp;
          err_o[Lanes2+lane].rec.pc <= s3_q[lane].ctx.pc;
          err_o[Lanes2+lane].rec.syndrome <=
              7'd1 + 7'({s3_q[lane].ctx.pc[OffsetBits-1:4], data_error_high[lane]});
          err_o[Lanes2+lane].rec.addr <= {line_of(s3_q[lane].ctx.pc), OffsetBits'(0)};
        end
      end
    end
  end

  // Fault injection hook
`ifdef GSC_FAULT_INJECT
  localparam int unsigned EntryBits = $bits(tag_entry_t);

  import "DPI-C" context function void gsc_flops_register(
    input string path,
    input int depth,
    input int width
  );
  export "DPI-C" function gsc_ram_flip;

  // The set is the row and its ways sit side by side, way 0 lowest, so the
  // harness flips a tag bit as it flips a RAM bit.
  function automatic void gsc_ram_flip(input int row, input int bit_index);
    tag_q[row][bit_index/EntryBits][bit_index%EntryBits] =
        ~tag_q[row][bit_index/EntryBits][bit_index%EntryBits];
  endfunction

  initial gsc_flops_register($sformatf("%m.tag_q"), Sets, Ways * EntryBits);
`endif

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) fill_req_o.valid && !fill_ready_i |=> $stable(
      fill_req_o
  ))
  else $error("gsc_ifetch: fill request changed before it was taken");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   rsp_q.valid |-> fill_q[rsp_q.id].valid && fill_q[rsp_q.id].sent && !fill_q[rsp_q.id].done)
  else $error("gsc_ifetch: fill data for an idle fill slot");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   rsp_q.valid |-> rsp_line_q == fill_q[rsp_q.id].line && rsp_way_q == fill_q[rsp_q.id].way)
  else $error("gsc_ifetch: registered line or way of the responding fill out of step");
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(tag_write_q))
  else $error("gsc_ifetch: two tag entries written at once");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   rsp_q.valid && rsp_q.last && !fill_q[rsp_q.id].cancel |->
                   tag_write_q[set_of({rsp_line_q, 7'd0})][rsp_way_q])
  else $error("gsc_ifetch: finished fill without its tag write");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   tag_write_q != '0 |-> rsp_q.valid && rsp_q.last && !fill_q[rsp_q.id].cancel)
  else $error("gsc_ifetch: tag write without a finished fill");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   rsp_q.valid && rsp_q.last |-> tag_entry_q == tag_entry_t'{
                       tag: tag_of({rsp_line_q, 7'd0}),
                       resp: (rsp_q.resp != AxiOkay) ? rsp_q.resp : rsp_slot.resp,
                       parity: tag_parity(
                           tag_of({rsp_line_q, 7'd0}),
                           (rsp_q.resp != AxiOkay) ? rsp_q.resp : rsp_slot.resp
                       )
                   })
  else $error("gsc_ifetch: registered tag entry differs from the finished fill");
  assert property (@(posedge clk) disable iff (!rst_ni)
                   s1_q[0].valid && s1_q[1].valid |-> s1_q[0].warp != s1_q[1].warp)
  else $error("gsc_ifetch: one warp looked up twice");
  assert property (@(posedge clk) disable iff (!rst_ni) quiesce_i |-> !s1_d[0].valid && !s1_d[1].valid)
  else $error("gsc_ifetch: fetch selected under quiesce");
  assert property (@(posedge clk) disable iff (!rst_ni) quiesce_i |-> !allocate)
  else $error("gsc_ifetch: fill allocated under quiesce");
  assert property (@(posedge clk) disable iff (!rst_ni) unsent != '0 && !req_q.valid |=> req_q.valid)
  else $error("gsc_ifetch: allocated fill not requested");
  for (genvar a = 0; a < Fills; a++) begin : g_fill_a
    for (genvar b = a + 1; b < Fills; b++) begin : g_fill_b
      assert property (@(posedge clk) disable iff (!rst_ni)
                       fill_q[a].valid && fill_q[b].valid &&
                       set_of({fill_q[a].line, 7'd0}) == set_of({fill_q[b].line, 7'd0}) |->
                       fill_q[a].way != fill_q[b].way)
      else $error("gsc_ifetch: two fill slots hold one way");
    end
  end
  for (genvar set = 0; set < Sets; set++) begin : g_tag_check
    for (genvar a = 0; a < Ways; a++) begin : g_way_a
      for (genvar b = a + 1; b < Ways; b++) begin : g_way_b
        assert property (@(posedge clk) disable iff (!rst_ni)
                         tag_valid_q[set][a] && tag_valid_q[set][b] |-> tag_q[set][a].tag != tag_q[set][b].tag)
        else $error("gsc_ifetch: one line held in two ways");
      end
    end
  end
`endif

endmodule
