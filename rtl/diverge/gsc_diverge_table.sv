// Split and merge tables of one slice, one RAM row per warp slot.
//
// Every change to a warp's tables is an event that runs through a four-stage
// pipeline at one event per cycle: select and read, correct, modify, then pick
// the next split and write back. Resolutions from the ordered path go first,
// and parks, initializations and re-joins wait as one pending bit per slot.
// The pick of the next running split and its stop PC sit in the write stage,
// so no stage holds both a table search and the stop-PC choice.
module gsc_diverge_table
  import gsc_pkg::*;
  import gsc_diverge_pkg::*;
#(
    parameter int unsigned NumSlots = MaxSlots
) (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */  // the synchronous use is the assertions' disable
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input resolve_t  res_i,
    input slot_vec_t init_req_i,
    input slot_vec_t park_req_i,
    input slot_vec_t rejoin_req_i,
    input slot_vec_t drop_i,

    input split_t    [MaxSlots-1:0] ctx_split_i,
    input pc_t       [MaxSlots-1:0] ctx_pc_i,
    input lmask_t    [MaxSlots-1:0] ctx_mask_i,
    input slot_vec_t                ctx_linked_i,
    input slot_vec_t                ctx_stop_valid_i,
    input pc_t       [MaxSlots-1:0] ctx_stop_pc_i,
    input lmask_t    [MaxSlots-1:0] live_i,
    input slot_vec_t                merge_en_i,
    input slot_vec_t                epoch_i,
    input slot_vec_t                dead_i,

    output ctx_load_t  load_o,
    output slot_vec_t  busy_o,
    output table_err_t err_o
);

  localparam int unsigned AddrBits = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int unsigned StarveLimit = 7;

  // Prepared event, from the select stage on
  typedef struct packed {
    logic   valid;
    event_e kind;
    slot_t  slot;
    split_t split;
    lmask_t mask;
    ipc_t   pc;
    lmask_t taken;
    lmask_t fall;
    logic   uniform;
    ipc_t   uniform_pc;
    logic   park;
    logic   elide;
    logic   taken_at_reconv;
    logic   fall_at_reconv;
    ipc_t   target_pc;
    ipc_t   fall_pc;
    ipc_t   reconv_pc;
    logic   gang_split;
    logic   merge_en;
    logic   epoch;
    logic   linked;
    logic   stop_valid;
    ipc_t   stop_pc;
  } stage_t;

  // Pending requests. The round-robin pick runs one cycle ahead into
  // pick_slot_q, so the select stage starts from flops.
  slot_vec_t init_pend_q;
  slot_vec_t park_pend_q;
  slot_vec_t rejoin_pend_q;
  slot_vec_t init_pend_d;
  slot_vec_t park_pend_d;
  slot_vec_t rejoin_pend_d;
  slot_vec_t pend_q;
  slot_vec_t served;
  logic      take_req;
  slot_vec_t next_gnt;
  logic      next_valid;
  logic      pick_valid_q;
  slot_t     pick_slot_q;
  logic      pick_hold;
  logic      req_valid;
  slot_t     req_slot;
  event_e    req_kind;

  assign pend_q    = init_pend_q | park_pend_q | rejoin_pend_q;
  assign req_valid = pick_valid_q && pend_q[pick_slot_q];
  assign req_slot  = pick_slot_q;

  always_comb begin
    if (init_pend_q[req_slot]) begin
      req_kind = EventInit;
    end else if (rejoin_pend_q[req_slot]) begin
      req_kind = EventRejoin;
    end else begin
      req_kind = EventPark;
    end
  end

  assign served = take_req ? slot_vec_t'(1) << req_slot : '0;
  assign init_pend_d = (init_pend_q & ~served & ~drop_i) | init_req_i;
  assign rejoin_pend_d = (rejoin_pend_q & ~(served & ~init_pend_q) & ~drop_i) | rejoin_req_i;
  assign park_pend_d = (park_pend_q & ~(served & ~init_pend_q & ~rejoin_pend_q) & ~drop_i) |
      park_req_i;
  assign pick_hold = req_valid && !take_req && !drop_i[req_slot];

  gsc_rr_arb #(
      .N(MaxSlots)
  ) u_req_arb (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .req_i    (init_pend_d | park_pend_d | rejoin_pend_d),
      .advance_i(!pick_hold),
      .gnt_o    (next_gnt),
      .valid_o  (next_valid)
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_slot_q  <= '0;
    end else if (!pick_hold) begin
      pick_valid_q <= next_valid;
      for (int t = 0; t < MaxSlots; t++) begin
        if (next_gnt[t]) pick_slot_q <= slot_t'(t);
      end
    end
  end

  // Event select: the skid entry, then the new resolution, then a request.
  // A request that has waited StarveLimit cycles goes ahead of a resolution,
  // which then waits in the skid entry.
  resolve_t       skid_q;
  resolve_t       skid_d;
  logic     [2:0] starve_q;
  logic           forced;
  resolve_t       pick_res;
  logic           sel_valid;
  event_e         sel_kind;
  slot_t          sel_slot;

  assign forced   = req_valid && (starve_q == 3'(StarveLimit)) && !skid_q.valid;
  assign take_req = req_valid && (forced || (!skid_q.valid && !res_i.valid));

  always_comb begin
    skid_d   = skid_q;
    pick_res = '0;
    if (take_req) begin
      if (res_i.valid) skid_d = res_i;
    end else if (skid_q.valid) begin
      pick_res = skid_q;
      skid_d   = res_i;
    end else begin
      pick_res = res_i;
    end
    if (drop_i[skid_d.slot]) skid_d.valid = 1'b0;
  end

  assign sel_valid = take_req ? !drop_i[req_slot] : (pick_res.valid && !drop_i[pick_res.slot]);
  assign sel_kind  = take_req ? req_kind : pick_res.kind;
  assign sel_slot  = take_req ? req_slot : pick_res.slot;

  // Running context of the event's warp, which holds still while its event is
  // busy. The comparisons wait for the correct stage to keep this one short.
  stage_t sel;

  always_comb begin
    sel            = '0;
    sel.valid      = sel_valid;
    sel.kind       = sel_kind;
    sel.slot       = sel_slot;
    sel.split      = ctx_split_i[sel_slot];
    sel.mask       = (sel_kind == EventInit) ? live_i[sel_slot] : ctx_mask_i[sel_slot];
    sel.merge_en   = merge_en_i[sel_slot];
    sel.linked     = ctx_linked_i[sel_slot];
    sel.stop_valid = ctx_stop_valid_i[sel_slot];
    sel.stop_pc    = ipc_of(ctx_stop_pc_i[sel_slot]);
    sel.pc         = ipc_of(ctx_pc_i[sel_slot]);
    sel.target_pc  = ipc_of(pick_res.target);
    sel.fall_pc    = ipc_of(pick_res.fall);
    sel.reconv_pc  = ipc_of(pick_res.reconv);
    sel.gang_split = pick_res.gang_split;
    sel.epoch      = pick_res.epoch;
    sel.taken      = pick_res.taken;
    if (sel_kind == EventExit) sel.mask = pick_res.lanes;
  end

  // Branch outcome against the running split
  function automatic stage_t prepare(stage_t raw);
    stage_t ev;
    logic   stop_hit;
    logic   gang_hit;
    ev = raw;
    ev.taken = raw.mask & raw.taken;
    ev.fall = raw.mask & ~raw.taken;
    ev.uniform = (ev.taken == '0) || (ev.fall == '0) || (raw.target_pc == raw.fall_pc);
    ev.uniform_pc = (ev.taken != '0) ? raw.target_pc : raw.fall_pc;
    ev.elide = raw.linked && (raw.reconv_pc == raw.stop_pc);
    ev.taken_at_reconv = (raw.target_pc == raw.reconv_pc);
    ev.fall_at_reconv = (raw.fall_pc == raw.reconv_pc);
    stop_hit = raw.stop_valid && (ev.uniform_pc == raw.stop_pc);
    gang_hit = raw.gang_split && raw.merge_en && !raw.linked && (ev.uniform_pc == raw.reconv_pc);
    unique case (raw.kind)
      EventInit, EventPark: ev.pc = raw.pc;
      EventBar:             ev.pc = raw.fall_pc;
      default:              ev.pc = ev.uniform_pc;
    endcase
    ev.park = (raw.kind == EventPark) || (raw.kind == EventBranch && ev.uniform &&
                                          (stop_hit || gang_hit));
    return ev;
  endfunction

  // Requests and the starvation count
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      init_pend_q   <= '0;
      park_pend_q   <= '0;
      rejoin_pend_q <= '0;
      skid_q        <= '0;
      starve_q      <= '0;
    end else begin
      init_pend_q   <= init_pend_d;
      park_pend_q   <= park_pend_d;
      rejoin_pend_q <= rejoin_pend_d;
      skid_q        <= skid_d;
      if (!req_valid || take_req) begin
        starve_q <= '0;
      end else if (starve_q != 3'(StarveLimit)) begin
        starve_q <= starve_q + 3'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Table RAM
  // ---------------------------------------------------------------------------

  logic                ram_we;
  logic [AddrBits-1:0] ram_waddr;
  logic [ RamBits-1:0] ram_wdata;
  logic [ RamBits-1:0] ram_rdata;

  gsc_ram_1r1w #(
      .Depth(NumSlots),
      .Width(RamBits)
  ) u_ram (
      .clk    (clk),
      .re_i   (sel_valid && sel_kind != EventInit),
      .raddr_i(AddrBits'(sel_slot)),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // ---------------------------------------------------------------------------
  // Correct stage
  // ---------------------------------------------------------------------------

  stage_t                              d_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the last word is padded past the row
  logic   [RowWords*WordBits-1:0]      d_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [         RowWords-1:0]      d_single;
  logic   [         RowWords-1:0]      d_double;
  logic   [         RowWords-1:0][6:0] d_syndrome;

  for (genvar k = 0; k < RowWords; k++) begin : g_dec
    gsc_secded_dec u_dec (
        .code_i    (ram_rdata[k*CodeBits+:CodeBits]),
        .data_o    (d_data[k*WordBits+:WordBits]),
        .single_o  (d_single[k]),
        .double_o  (d_double[k]),
        .syndrome_o(d_syndrome[k])
    );
  end

  logic       d_read;
  logic [6:0] d_first_syndrome;

  assign d_read = d_q.valid && d_q.kind != EventInit;

  always_comb begin
    d_first_syndrome = '0;
    for (int k = RowWords - 1; k >= 0; k--) begin
      if (d_single[k] || d_double[k]) d_first_syndrome = d_syndrome[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Modify stage
  // ---------------------------------------------------------------------------

  stage_t           m_q;
  table_row_t       m_read_q;
  logic             m_single_q;
  logic             m_double_q;
  logic       [6:0] m_syndrome_q;

  // Events of one warp back to back take the row written ahead of them. The
  // correct stage takes it from the write stage or from the row written a
  // cycle earlier, and the modify stage from the write stage, with the
  // choice made a cycle ahead so the modify stage starts from flops.
  /* verilator lint_off UNUSEDSIGNAL */  // the write stage needs only the slot and split
  stage_t           w_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             w_single_q;
  logic             w_double_q;
  logic       [6:0] w_syndrome_q;
  table_row_t       w_row_q;
  logic             w_write;
  logic             h1_valid_q;
  slot_t            h1_slot_q;
  table_row_t       h1_row_q;
  logic             m_from_w_q;
  logic             d_from_w;
  logic             d_from_h1;
  table_row_t       m_in;

  assign d_from_w  = w_q.valid && w_q.slot == d_q.slot;
  assign d_from_h1 = h1_valid_q && h1_slot_q == d_q.slot;
  assign m_in      = m_from_w_q ? w_row_q : m_read_q;

  // Row searches
  split_t m_split_free;
  logic   m_split_free_any;
  split_t m_merge_free;
  logic   m_merge_free_any;

  always_comb begin
    m_split_free     = '0;
    m_split_free_any = 1'b0;
    m_merge_free     = '0;
    m_merge_free_any = 1'b0;
    for (int i = MaxSplits - 1; i >= 0; i--) begin
      if (m_in.split[i].state == SplitFree) begin
        m_split_free     = split_t'(i);
        m_split_free_any = 1'b1;
      end
      if (!m_in.merge[i].valid) begin
        m_merge_free     = split_t'(i);
        m_merge_free_any = 1'b1;
      end
    end
  end

  function automatic split_entry_t new_split(ipc_t pc, lmask_t mask, logic linked, split_t link);
    split_entry_t entry;
    entry        = '0;
    entry.state  = SplitReady;
    entry.pc     = pc;
    entry.mask   = mask;
    entry.linked = linked;
    entry.link   = link;
    return entry;
  endfunction

  // A merge entry that fires at base level on the gang's re-join PC parks there
  /* verilator lint_off UNUSEDSIGNAL */  // masks of the entry are replaced by the caller
  function automatic split_entry_t fired_split(merge_entry_t entry, lmask_t mask, logic gang_wait,
                                               ipc_t gang_pc);
    split_entry_t fired;
    fired = new_split(entry.reconv, mask, entry.outer_valid, entry.outer);
    if (!entry.outer_valid && gang_wait && entry.reconv == gang_pc) fired.state = SplitGang;
    return fired;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  table_row_t                 m_row;
  logic                       m_alloc_fail;
  logic       [MaxSplits-1:0] m_fire;
  split_t                     m_fire_idx;

  /* verilator lint_off UNUSEDSIGNAL */  // only the mask and link of the running split are read
  always_comb begin
    split_t       s;
    split_entry_t running;
    split_entry_t taken_side;
    split_entry_t fall_side;
    split_t       link;
    lmask_t       arrived;
    lmask_t       exit_lanes;

    m_row        = m_in;
    m_alloc_fail = 1'b0;
    m_fire       = '0;
    m_fire_idx   = '0;
    s            = m_q.split;
    running      = m_in.split[s];
    exit_lanes   = '0;

    taken_side   = new_split(m_q.target_pc, m_q.taken, running.linked, running.link);
    fall_side    = new_split(m_q.fall_pc, m_q.fall, running.linked, running.link);

    unique case (m_q.kind)
      EventInit: begin
        m_row = '0;
        m_row.split[0] = new_split(m_q.pc, m_q.mask, 1'b0, '0);
      end

      EventRejoin: begin
        m_row.gang_wait = 1'b0;
        for (int i = 0; i < MaxSplits; i++) begin
          if (m_in.split[i].state == SplitGang) m_row.split[i].state = SplitReady;
        end
      end

      EventBranch: begin
        if (m_q.gang_split && m_q.merge_en) begin
          m_row.gang_wait = 1'b1;
          m_row.gang_pc   = m_q.reconv_pc;
        end
        if (m_q.uniform) begin
          m_row.split[s].state = SplitReady;
          m_row.split[s].pc    = m_q.uniform_pc;
        end else if (!m_split_free_any && !(m_q.merge_en && !m_q.elide &&
                                            (m_q.taken_at_reconv || m_q.fall_at_reconv))) begin
          m_alloc_fail = 1'b1;
        end else if (!m_q.merge_en) begin
          m_row.split[s] = taken_side;
          m_row.split[m_split_free] = fall_side;
        end else if (m_q.elide) begin
          // The new merge point is the current one, so both sides link there
          if (m_q.taken_at_reconv) begin
            m_row.merge[running.link].arrived = m_in.merge[running.link].arrived | m_q.taken;
            m_row.split[s] = fall_side;
          end else if (m_q.fall_at_reconv) begin
            m_row.merge[running.link].arrived = m_in.merge[running.link].arrived | m_q.fall;
            m_row.split[s] = taken_side;
          end else begin
            m_row.split[s] = taken_side;
            m_row.split[m_split_free] = fall_side;
          end
        end else if (!m_merge_free_any) begin
          m_alloc_fail = 1'b1;
        end else begin
          m_row.merge[m_merge_free] = '{
              valid: 1'b1,
              reconv: m_q.reconv_pc,
              expected: running.mask,
              arrived:
              (
              m_q.taken_at_reconv ? m_q.taken : '0
              ) | (
              m_q.fall_at_reconv ? m_q.fall : '0
              ),
              outer_valid: running.linked,
              outer: running.link
          };
          taken_side.linked = 1'b1;
          taken_side.link = m_merge_free;
          fall_side.linked = 1'b1;
          fall_side.link = m_merge_free;
          if (m_q.taken_at_reconv) begin
            m_row.split[s] = fall_side;
          end else if (m_q.fall_at_reconv) begin
            m_row.split[s] = taken_side;
          end else begin
            m_row.split[s] = taken_side;
            m_row.split[m_split_free] = fall_side;
          end
        end
      end

      EventBar: begin
        m_row.split[s].state = SplitBar;
        m_row.split[s].pc    = m_q.pc;
        m_row.split[s].epoch = m_q.epoch;
      end

      EventExit: begin
        exit_lanes = m_q.mask;
        for (int i = 0; i < MaxSplits; i++) begin
          m_row.split[i].mask = m_in.split[i].mask & ~exit_lanes;
          if (m_row.split[i].mask == '0) m_row.split[i] = '0;
        end
        for (int j = 0; j < MaxSplits; j++) begin
          if (m_in.merge[j].valid) begin
            m_row.merge[j].expected = m_in.merge[j].expected & ~exit_lanes;
            m_row.merge[j].arrived  = m_in.merge[j].arrived & ~exit_lanes;
            if (m_row.merge[j].expected == m_row.merge[j].arrived) begin
              m_fire[j]      = (m_row.merge[j].expected != '0);
              m_row.merge[j] = '0;
            end
          end
        end
        for (int j = MaxSplits - 1; j >= 0; j--) begin
          if (m_fire[j]) m_fire_idx = split_t'(j);
        end
        if (m_fire != '0) begin
          m_row.split[s] = fired_split(
            m_in.merge[m_fire_idx],
            m_in.merge[m_fire_idx].expected & ~exit_lanes,
            m_in.gang_wait,
            m_in.gang_pc
          );
        end
      end

      default: begin  // EventPark
        m_row.split[s].pc = m_q.pc;
      end
    endcase

    // Arrival at the stop PC: join the merge entry, or park for the gang. It
    // reads the row as it came in, because the event itself changes neither
    // the split's mask and link nor the merge entries when it parks.
    link    = running.link;
    arrived = m_in.merge[link].arrived | running.mask;
    if (m_q.park) begin
      if (!running.linked) begin
        m_row.split[s].state = SplitGang;
      end else if (arrived == m_in.merge[link].expected) begin
        m_row.split[s] = fired_split(m_in.merge[link], arrived, m_in.gang_wait, m_in.gang_pc);
        m_row.merge[link] = '0;
      end else begin
        m_row.merge[link].arrived = arrived;
        m_row.split[s] = '0;
      end
    end

    // Waits whose barrier has completed are ready again
    for (int i = 0; i < MaxSplits; i++) begin
      if (m_row.split[i].state == SplitBar && m_row.split[i].epoch != epoch_i[m_q.slot]) begin
        m_row.split[i].state = SplitReady;
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Write stage: pick the next running split and its stop PC
  // ---------------------------------------------------------------------------


  logic [MaxSplits-1:0] w_ready;
  logic [MaxSplits-1:0] w_bar;
  logic [MaxSplits-1:0] w_gang;
  split_t w_start;
  logic w_ready_any;
  split_t w_ready_idx;
  logic w_bar_any;
  split_t w_bar_idx;
  split_t w_pick;
  /* verilator lint_off UNUSEDSIGNAL */  // the state is known from the pick
  split_entry_t w_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < MaxSplits; i++) begin
      w_ready[i] = (w_row_q.split[i].state == SplitReady);
      w_bar[i]   = (w_row_q.split[i].state == SplitBar);
      w_gang[i]  = (w_row_q.split[i].state == SplitGang);
    end
    w_start     = split_t'(w_q.split + 3'd1);
    w_ready_any = 1'b0;
    w_ready_idx = '0;
    w_bar_any   = 1'b0;
    w_bar_idx   = '0;
    for (int k = 0; k < MaxSplits; k++) begin
      split_t probe;
      probe = split_t'(w_start + split_t'(k));
      if (!w_ready_any && w_ready[probe]) begin
        w_ready_any = 1'b1;
        w_ready_idx = probe;
      end
      if (!w_bar_any && w_bar[probe]) begin
        w_bar_any = 1'b1;
        w_bar_idx = probe;
      end
    end
  end

  assign w_pick  = w_ready_any ? w_ready_idx : w_bar_idx;
  assign w_entry = w_row_q.split[w_pick];
  assign w_write = w_q.valid && !dead_i[w_q.slot] && !drop_i[w_q.slot] && !w_double_q;

  always_comb begin
    load_o             = '0;
    load_o.valid       = w_write;
    load_o.slot        = w_q.slot;
    load_o.ready       = w_ready_any;
    load_o.waiting     = !w_ready_any && w_bar_any;
    load_o.split       = w_pick;
    load_o.pc          = pc_of(w_entry.pc);
    load_o.mask        = w_entry.mask;
    load_o.linked      = w_entry.linked;
    load_o.epoch       = w_entry.epoch;
    load_o.gang_parked = (w_gang != '0);
    load_o.all_wait    = !w_ready_any && (w_gang == '0);
    if (w_entry.linked) begin
      load_o.stop_valid = 1'b1;
      load_o.stop_pc    = pc_of(w_row_q.merge[w_entry.link].reconv);
    end else if (w_row_q.gang_wait) begin
      load_o.stop_valid = 1'b1;
      load_o.stop_pc    = pc_of(w_row_q.gang_pc);
    end
  end

  // Encode and write back, which also scrubs the row
  logic [RowWords*WordBits-1:0] w_data;

  assign w_data = (RowWords * WordBits)'(w_row_q);

  for (genvar k = 0; k < RowWords; k++) begin : g_enc
    gsc_secded_enc u_enc (
        .data_i(w_data[k*WordBits+:WordBits]),
        .code_o(ram_wdata[k*CodeBits+:CodeBits])
    );
  end

  assign ram_we    = w_write;
  assign ram_waddr = AddrBits'(w_q.slot);

  // Error report of the event in the write stage
  always_comb begin
    err_o               = '0;
    err_o.valid         = w_q.valid && !dead_i[w_q.slot] && (w_single_q || w_double_q);
    err_o.uncorrectable = w_double_q;
    err_o.slot          = w_q.slot;
    err_o.syndrome      = w_syndrome_q;
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      d_q          <= '0;
      m_q          <= '0;
      m_read_q     <= '0;
      m_single_q   <= 1'b0;
      m_double_q   <= 1'b0;
      m_syndrome_q <= '0;
      w_q          <= '0;
      w_row_q      <= '0;
      w_single_q   <= 1'b0;
      w_double_q   <= 1'b0;
      w_syndrome_q <= '0;
      h1_valid_q   <= 1'b0;
      h1_slot_q    <= '0;
      h1_row_q     <= '0;
      m_from_w_q   <= 1'b0;
    end else begin
      d_q <= sel;

      m_q <= prepare(d_q);
      if (drop_i[d_q.slot]) m_q.valid <= 1'b0;
      m_from_w_q   <= m_q.valid && m_q.slot == d_q.slot;
      m_syndrome_q <= d_first_syndrome;
      if (d_from_w) begin
        m_read_q   <= w_row_q;
        m_single_q <= 1'b0;
        m_double_q <= w_double_q;
      end else if (d_from_h1) begin
        m_read_q   <= h1_row_q;
        m_single_q <= 1'b0;
        m_double_q <= 1'b0;
      end else begin
        m_read_q   <= table_row_t'(d_data);
        m_single_q <= d_read && (d_single != '0);
        m_double_q <= d_read && (d_double != '0);
      end

      w_q <= m_q;
      if (drop_i[m_q.slot]) w_q.valid <= 1'b0;
      w_row_q      <= m_row;
      w_single_q   <= m_single_q && !m_from_w_q;
      w_double_q   <= m_from_w_q ? w_double_q : m_double_q;
      w_syndrome_q <= m_syndrome_q;

      h1_valid_q   <= w_write;
      h1_slot_q    <= w_q.slot;
      h1_row_q     <= w_row_q;
    end
  end

  // Busy: an event of the slot is pending or will be in a stage next cycle
  slot_vec_t busy_d;

  always_comb begin
    busy_d = init_pend_d | park_pend_d | rejoin_pend_d;
    if (skid_d.valid) busy_d[skid_d.slot] = 1'b1;
    if (sel.valid) busy_d[sel.slot] = 1'b1;
    if (d_q.valid && !drop_i[d_q.slot]) busy_d[d_q.slot] = 1'b1;
    if (m_q.valid && !drop_i[m_q.slot]) busy_d[m_q.slot] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o <= '0;
    end else begin
      busy_o <= busy_d;
    end
  end

`ifndef SYNTHESIS
  // Splits and parked lanes of the row as written are disjoint and cover the live threads
  lmask_t covered;
  logic   overlap;

  always_comb begin
    covered = '0;
    overlap = 1'b0;
    for (int i = 0; i < MaxSplits; i++) begin
      if (w_row_q.split[i].state != SplitFree) begin
        overlap = overlap || ((covered & w_row_q.split[i].mask) != '0);
        covered = covered | w_row_q.split[i].mask;
      end
      if (w_row_q.merge[i].valid) begin
        overlap = overlap || ((covered & w_row_q.merge[i].arrived) != '0);
        covered = covered | w_row_q.merge[i].arrived;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) w_write |-> !overlap)
  else $error("gsc_diverge_table: split masks overlap");

  assert property (@(posedge clk) disable iff (!rst_ni) w_write |-> (covered == live_i[w_q.slot]))
  else $error("gsc_diverge_table: splits do not cover the live threads");

  assert property (@(posedge clk) disable iff (!rst_ni) m_q.valid |-> !m_alloc_fail)
  else $error("gsc_diverge_table: more than eight splits or merge entries");

  assert property (@(posedge clk) disable iff (!rst_ni) m_q.valid |-> $onehot0(m_fire))
  else $error("gsc_diverge_table: one exit completed two merge entries");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   (m_q.valid && m_q.kind inside {EventBranch, EventBar, EventExit, EventPark} &&
                    !m_double_q) |-> (m_in.split[m_q.split].state == SplitReady ||
                                      m_in.split[m_q.split].state == SplitBar))
  else $error("gsc_diverge_table: event for a split that does not run");

  assert property (@(posedge clk) disable iff (!rst_ni) (w_write && w_gang != '0) |-> $onehot(
      w_ready | w_bar | w_gang
  ))
  else $error("gsc_diverge_table: gang-parked warp with more than one split");

  assert property (@(posedge clk) disable iff (!rst_ni) res_i.valid |-> !(skid_q.valid && take_req))
  else $error("gsc_diverge_table: resolution lost");
`endif

endmodule
