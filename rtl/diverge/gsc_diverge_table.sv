// Split and merge tables of one slice, one RAM row per warp slot. Every change to a warp's tables is an event that runs through a
// five-stage pipeline at one event per cycle (select and read, correct,
// modify, write back with the pick of the next split, and load of the running
// context), and gsc_diverge_select chooses the event. The load stage starts
// from flops with a one-hot slot valid, because it fans out to every warp of
// the slice.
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
    input logic      res_entry_i,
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
    output slot_vec_t  load_valid_o,
    output slot_vec_t  busy_o,
    output slot_vec_t  entry_busy_o,
    output logic       credit_o,
    output logic [2:0] entries_o,
    output table_err_t err_o
);

  localparam int unsigned AddrBits = (NumSlots > 1) ? $clog2(NumSlots) : 1;

  // Event select
  stage_t    sel;
  slot_vec_t select_busy;

  gsc_diverge_select u_select (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .res_i           (res_i),
      .res_entry_i     (res_entry_i),
      .init_req_i      (init_req_i),
      .park_req_i      (park_req_i),
      .rejoin_req_i    (rejoin_req_i),
      .drop_i          (drop_i),
      .ctx_split_i     (ctx_split_i),
      .ctx_pc_i        (ctx_pc_i),
      .ctx_mask_i      (ctx_mask_i),
      .ctx_linked_i    (ctx_linked_i),
      .ctx_stop_valid_i(ctx_stop_valid_i),
      .ctx_stop_pc_i   (ctx_stop_pc_i),
      .live_i          (live_i),
      .merge_en_i      (merge_en_i),
      .sel_o           (sel),
      .busy_o          (select_busy),
      .entry_busy_o    (entry_busy_o),
      .credit_o        (credit_o),
      .entries_o       (entries_o)
  );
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
      EventInit, EventPark, EventRejoin: ev.pc = raw.pc;
      EventBar:             ev.pc = raw.fall_pc;
      default:              ev.pc = ev.uniform_pc;
    endcase
    ev.park = (raw.kind == EventPark) || (raw.kind == EventBranch && ev.uniform &&
                                          (stop_hit || gang_hit));
    return ev;
  endfunction


  // Table RAM
  logic                ram_we;
  logic [AddrBits-1:0] ram_waddr;
  logic [ RamBits-1:0] ram_wdata;
  logic [ RamBits-1:0] ram_rdata;

  gsc_ram_1r1w #(
      .Depth(NumSlots),
      .Width(RamBits)
  ) u_ram (
      .clk    (clk),
      .re_i   (sel.valid && sel.kind != EventInit),
      .raddr_i(AddrBits'(sel.slot)),
      .rdata_o(ram_rdata),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata)
  );

  // Correct stage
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
  logic [RowWordBits-1:0] d_first_word;

  assign d_read = d_q.valid && d_q.kind != EventInit;

  always_comb begin
    d_first_syndrome = '0;
    d_first_word = '0;
    for (int k = RowWords - 1; k >= 0; k--) begin
      if (d_single[k] || d_double[k]) begin
        d_first_syndrome = d_syndrome[k];
        d_first_word = RowWordBits'(k);
      end
    end
  end

  // Modify stage
  stage_t           m_q;
  table_row_t       m_read_q;
  logic             m_single_q;
  logic             m_double_q;
  logic       [6:0] m_syndrome_q;
  logic       [RowWordBits-1:0] m_word_q;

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
  logic       [RowWordBits-1:0] w_word_q;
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

  // A merge entry that fires at base level on the gang's re-join PC parks there.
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
          // The new merge point is the current one, so both sides link there.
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

    // Arrival at the stop PC
    //
    // The split joins the merge entry or parks for the gang. We read the row
    // as it came in, because a park changes neither the split's mask and link
    // nor the merge entries.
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

    // Barrier waits released
    for (int i = 0; i < MaxSplits; i++) begin
      if (m_row.split[i].state == SplitBar && m_row.split[i].epoch != epoch_i[m_q.slot]) begin
        m_row.split[i].state = SplitReady;
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // Write stage
  //
  // The next split is the first ready one after the stopped split, else the
  // first ready one, else a barrier wait in the same order. Every split's stop
  // PC is looked up beside the pick, so only a one-hot select follows it.
  logic         [MaxSplits-1:0] w_ready;
  logic         [MaxSplits-1:0] w_bar;
  logic         [MaxSplits-1:0] w_gang;
  logic         [MaxSplits-1:0] w_after;
  logic         [MaxSplits-1:0] w_ready_first;
  logic         [MaxSplits-1:0] w_bar_first;
  logic         [MaxSplits-1:0] w_pick_vec;
  logic                         w_ready_any;
  logic                         w_bar_any;
  split_t                       w_pick;
  ipc_t         [MaxSplits-1:0] w_stop_pc;
  ipc_t                         w_entry_stop_pc;
  /* verilator lint_off UNUSEDSIGNAL */  // the state is known from the pick
  split_entry_t                 w_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [MaxSplits-1:0] first_after(logic [MaxSplits-1:0] candidates,
                                                       logic [MaxSplits-1:0] after);
    logic [MaxSplits-1:0] upper;
    upper = candidates & after;
    if (upper != '0) return upper & (~upper + 1'b1);
    return candidates & (~candidates + 1'b1);
  endfunction

  always_comb begin
    for (int i = 0; i < MaxSplits; i++) begin
      w_ready[i]   = (w_row_q.split[i].state == SplitReady);
      w_bar[i]     = (w_row_q.split[i].state == SplitBar);
      w_gang[i]    = (w_row_q.split[i].state == SplitGang);
      w_after[i]   = (split_t'(i) > w_q.split);
      w_stop_pc[i] = '0;
      if (w_row_q.split[i].linked) begin
        w_stop_pc[i] = w_row_q.merge[w_row_q.split[i].link].reconv;
      end else if (w_row_q.gang_wait) begin
        w_stop_pc[i] = w_row_q.gang_pc;
      end
    end
  end

  assign w_ready_first = first_after(w_ready, w_after);
  assign w_bar_first   = first_after(w_bar, w_after);
  assign w_ready_any   = (w_ready != '0);
  assign w_bar_any     = (w_bar != '0);

  // With nothing to pick, split 0 is loaded as not ready.
  always_comb begin
    if (w_ready_any) begin
      w_pick_vec = w_ready_first;
    end else if (w_bar_any) begin
      w_pick_vec = w_bar_first;
    end else begin
      w_pick_vec = MaxSplits'(1);
    end
  end

  always_comb begin
    w_pick          = '0;
    w_entry         = '0;
    w_entry_stop_pc = '0;
    for (int i = 0; i < MaxSplits; i++) begin
      if (w_pick_vec[i]) begin
        w_pick          = w_pick | split_t'(i);
        w_entry         = w_entry | w_row_q.split[i];
        w_entry_stop_pc = w_entry_stop_pc | w_stop_pc[i];
      end
    end
  end

  // The slot arrives one-hot, so the dead and drop checks need no slot mux.
  slot_vec_t w_slot_vec_q;
  logic      w_dead;
  logic      w_blocked;

  assign w_dead    = (w_slot_vec_q & dead_i) != '0;
  assign w_blocked = (w_slot_vec_q & (dead_i | drop_i)) != '0;
  assign w_write   = w_q.valid && !w_blocked && !w_double_q;

  ctx_load_t w_load;

  always_comb begin
    w_load             = '0;
    w_load.valid       = w_write;
    w_load.slot        = w_q.slot;
    w_load.ready       = w_ready_any;
    w_load.waiting     = !w_ready_any && w_bar_any;
    w_load.split       = w_pick;
    w_load.pc          = pc_of(w_entry.pc);
    w_load.mask        = w_entry.mask;
    w_load.linked      = w_entry.linked;
    w_load.epoch       = w_entry.epoch;
    w_load.gang_parked = (w_gang != '0);
    w_load.all_wait    = !w_ready_any && (w_gang == '0);
    w_load.stop_valid  = w_entry.linked || w_row_q.gang_wait;
    w_load.stop_pc     = pc_of(w_entry_stop_pc);
  end

  // Encode and write back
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

  // Error report of the event
  table_err_t w_err;

  always_comb begin
    w_err               = '0;
    w_err.valid         = w_q.valid && !w_dead && (w_single_q || w_double_q);
    w_err.uncorrectable = w_double_q;
    w_err.slot          = w_q.slot;
    w_err.syndrome      = w_syndrome_q;
    w_err.word          = w_word_q;
    w_err.pc            = pc_of(w_q.pc);
    if (w_q.kind inside {EventBranch, EventBar, EventExit}) w_err.pc = pc_of(w_q.fall_pc - 1'b1);
  end

  // Load stage
  //
  // The context and the error report leave a cycle after the write. The load
  // drives every warp of the slice, so its slot arrives decoded, and a kill or
  // halt in this cycle still stops it.
  ctx_load_t  load_q;
  slot_vec_t  load_slot_q;
  table_err_t err_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q      <= '0;
      load_slot_q <= '0;
      err_q       <= '0;
    end else begin
      load_q <= w_load;
      for (int t = 0; t < MaxSlots; t++) begin
        load_slot_q[t] <= w_q.valid && !w_double_q && w_slot_vec_q[t] && !dead_i[t] && !drop_i[t];
      end
      err_q <= w_err;
    end
  end

  always_comb begin
    load_o       = load_q;
    load_o.valid = load_q.valid && !drop_i[load_q.slot];
  end

  assign load_valid_o = load_slot_q & ~drop_i;
  assign err_o        = err_q;

  // Pipeline registers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      d_q          <= '0;
      m_q          <= '0;
      m_read_q     <= '0;
      m_single_q   <= 1'b0;
      m_double_q   <= 1'b0;
      m_syndrome_q <= '0;
      m_word_q     <= '0;
      w_q          <= '0;
      w_slot_vec_q <= '0;
      w_row_q      <= '0;
      w_single_q   <= 1'b0;
      w_double_q   <= 1'b0;
      w_syndrome_q <= '0;
      w_word_q     <= '0;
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
      m_word_q     <= d_first_word;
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
      w_slot_vec_q <= slot_vec_t'(1) << m_q.slot;
      w_row_q      <= m_row;
      w_single_q   <= m_single_q && !m_from_w_q;
      w_double_q   <= m_from_w_q ? w_double_q : m_double_q;
      w_syndrome_q <= m_syndrome_q;
      w_word_q     <= m_word_q;

      h1_valid_q   <= w_write;
      h1_slot_q    <= w_q.slot;
      h1_row_q     <= w_row_q;
    end
  end

  // Busy slots
  slot_vec_t busy_stage;

  always_comb begin
    busy_stage = '0;
    if (d_q.valid) busy_stage[d_q.slot] = 1'b1;
    if (m_q.valid) busy_stage[m_q.slot] = 1'b1;
    if (w_q.valid) busy_stage[w_q.slot] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o <= '0;
    end else begin
      busy_o <= select_busy | (busy_stage & ~drop_i);
    end
  end

`ifndef SYNTHESIS
  // Masks of the written row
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

  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(
      load_slot_q
  ) && (load_q.valid == (load_slot_q != '0)) && (!load_q.valid || load_slot_q[load_q.slot]))
  else $error("gsc_diverge_table: load slot and decoded valid disagree");
`endif

endmodule
