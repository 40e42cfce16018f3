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
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       piece_valid_i,
    output logic                       piece_ready_o,
    input  piece_t                     piece_i,
    output delivery_t                  delivery_o,
    output lookup_t                    lookup_o,
    output store_done_t                store_done_o,
    output logic                       read_req_valid_o,
    input  logic                       read_req_ready_i,
    output read_req_t                  read_req_o,
    input  read_beat_t                 read_beat_i,
    output logic                       write_req_valid_o,
    input  logic                       write_req_ready_i,
    output write_req_t                 write_req_o,
    input  logic                       b_valid_i,
    input  logic         [        1:0] b_resp_i,
    output logic                       b_ready_o,
    input  logic                       inv_req_i,
    output logic                       inv_done_o,
    input  logic         [MaxCtas-1:0] killed_i,
    output err_evt_t                   err_o,
    output islot_t                     parity_islot_o,
    input  warp_t                      parity_warp_i,
    input  pc_t                        parity_pc_i,
    input  smask_t                     parity_group_i,
    output err_evt_t                   line_err_o,
    output err_evt_t                   target_err_o,
    output logic         [MaxCtas-1:0] target_kill_o,
    output wdata_check_t               wdata_check_o,
    output logic                       empty_o,
    output logic                       idle_o,
    output logic         [MaxCtas-1:0] cta_busy_o
);

  localparam int unsigned Ways = Cfg.l1_ways;
  localparam int unsigned SetBits = $clog2(Cfg.l1_sets);
  localparam int unsigned WayBits = $clog2(Ways);
  localparam int unsigned WriteEntries = 1 << $clog2(Cfg.max_writes + 16);
  localparam int unsigned TargetBits = $clog2(TargetsPerMshr);
  localparam int unsigned TargetRowBits = $clog2(MshrCount * TargetsPerMshr);

  typedef logic [SetBits-1:0] set_t;
  typedef logic [WayBits-1:0] way_t;
  typedef logic [WriteEntries-1:0] wmask_t;
  typedef logic [MshrCount-1:0] mmask_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Set field of the line address
  function automatic set_t line_set(line_t line);
    return line[SetBits-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Lookup pipeline
  logic   lookup_valid;
  piece_t lookup;
  logic   decide_valid;
  piece_t decide;
  logic   stall;
  set_t   read_set;
  logic   decide_wait;
  logic   decide_live;
  logic   hold;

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

  // Unit wiring
  logic       [         Ways-1:0] tag_match;
  logic                           hit;
  line_data_t                     hit_data;
  logic                           victim_any;
  way_t                           victim_way;
  mmask_t                         line_mshrs;
  logic                           merge_any;
  logic                           merge_full;
  logic                           free_any;
  mmask_t                         mshr_valid;
  mmask_t                         mshr_data_done;
  logic       [              1:0] beat_index;
  line_t                          entry_line;
  way_t                           entry_way;
  logic                           entry_has_way;
  logic                           entry_no_install;
  logic                           entry_error;
  logic       [              1:0] entry_resp;
  logic       [     TargetBits:0] entry_targets;
  islot_t                         target_islot;
  gmask_t                         target_lanes;
  offsets_t                       target_offsets;
  logic                           target_lost;
  logic                           target_re;
  logic       [TargetRowBits-1:0] target_raddr;
  mshr_t                          drain_mshr;
  logic       [     TargetBits:0] drain_target;
  logic                           drain_send;
  logic                           drain_refetch;
  logic                           drain_accept;
  logic                           drain_last;
  logic                           drain_idle;
  mmask_t                         drain_busy;
  mmask_t                         fill_checked;
  line_t                          drain_line;
  way_t                           drain_way;
  line_data_t                     line_data;
  logic                           install;
  logic                           install_cancel;
  wmask_t                         line_writes;
  wmask_t                         write_done_now;
  logic                           write_full;
  logic                           write_empty;

  // Lookup decision
  logic                           is_load;
  logic                           is_store;
  logic                           allocate;
  logic                           merge;
  logic                           enqueue_write;
  mmask_t                         store_marks;

  // A load piece of a killed CTA returns at once with no data, so it opens
  // no MSHR and sends no read after the kill
  logic                           decide_dead;
  logic                           dead_load;

  assign decide_dead = killed_i[decide.cta];
  assign dead_load = decide_live && !decide.store && decide_dead;
  assign is_load = decide_live && !decide.store && !decide_dead;
  assign is_store = decide_live && decide.store;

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

  // Tag and data arrays
  gsc_lsu_l1_array #(
      .Cfg(Cfg)
  ) u_array (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .read_set_i      (read_set),
      .decide_i        (decide),
      .decide_live_i   (decide_live),
      .is_store_i      (is_store),
      .stall_i         (stall),
      .allocate_i      (allocate),
      .tag_match_o     (tag_match),
      .hit_o           (hit),
      .hit_data_o      (hit_data),
      .victim_any_o    (victim_any),
      .victim_way_o    (victim_way),
      .install_i       (install),
      .install_cancel_i(install_cancel),
      .install_line_i  (drain_line),
      .install_way_i   (drain_way),
      .install_data_i  (line_data),
      .inv_req_i       (inv_req_i),
      .err_o           (err_o),
      .parity_islot_o  (parity_islot_o),
      .parity_warp_i   (parity_warp_i),
      .parity_pc_i     (parity_pc_i),
      .parity_group_i  (parity_group_i)
  );

  // MSHRs and target rows
  gsc_lsu_l1_mshr #(
      .Cfg(Cfg)
  ) u_mshr (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .decide_i          (decide),
      .allocate_i        (allocate),
      .merge_i           (merge),
      .store_marks_i     (store_marks),
      .victim_any_i      (victim_any),
      .victim_way_i      (victim_way),
      .line_mshrs_o      (line_mshrs),
      .merge_any_o       (merge_any),
      .merge_full_o      (merge_full),
      .free_any_o        (free_any),
      .mshr_valid_o      (mshr_valid),
      .mshr_data_done_o  (mshr_data_done),
      .line_writes_i     (line_writes),
      .write_done_now_i  (write_done_now),
      .read_beat_i       (read_beat_i),
      .beat_index_o      (beat_index),
      .read_req_valid_o  (read_req_valid_o),
      .read_req_ready_i  (read_req_ready_i),
      .read_req_o        (read_req_o),
      .drain_busy_i      (drain_busy),
      .drain_mshr_i      (drain_mshr),
      .drain_refetch_i   (drain_refetch),
      .drain_accept_i    (drain_accept),
      .drain_last_i      (drain_last),
      .fill_checked_i    (fill_checked),
      .entry_line_o      (entry_line),
      .entry_way_o       (entry_way),
      .entry_has_way_o   (entry_has_way),
      .entry_no_install_o(entry_no_install),
      .entry_error_o     (entry_error),
      .entry_resp_o      (entry_resp),
      .entry_targets_o   (entry_targets),
      .target_re_i       (target_re),
      .target_raddr_i    (target_raddr),
      .target_islot_o    (target_islot),
      .target_lanes_o    (target_lanes),
      .target_offsets_o  (target_offsets),
      .target_lost_o     (target_lost),
      .inv_req_i         (inv_req_i),
      .killed_i          (killed_i),
      .target_err_o      (target_err_o),
      .target_kill_o     (target_kill_o)
  );

  // Line buffers and fill drain
  gsc_lsu_l1_fill #(
      .Cfg(Cfg)
  ) u_fill (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .read_beat_i       (read_beat_i),
      .beat_index_i      (beat_index),
      .entry_line_i      (entry_line),
      .entry_way_i       (entry_way),
      .entry_has_way_i   (entry_has_way),
      .entry_no_install_i(entry_no_install),
      .entry_error_i     (entry_error),
      .entry_targets_i   (entry_targets),
      .is_load_i         (is_load),
      .tag_match_i       (tag_match),
      .dead_load_i       (dead_load),
      .enqueue_write_i   (enqueue_write),
      .decide_line_i     (decide.line),
      .inv_req_i         (inv_req_i),
      .drain_mshr_o      (drain_mshr),
      .drain_target_o    (drain_target),
      .drain_send_o      (drain_send),
      .drain_refetch_o   (drain_refetch),
      .drain_accept_o    (drain_accept),
      .drain_last_o      (drain_last),
      .drain_idle_o      (drain_idle),
      .drain_busy_o      (drain_busy),
      .fill_checked_o    (fill_checked),
      .drain_line_o      (drain_line),
      .drain_way_o       (drain_way),
      .line_data_o       (line_data),
      .install_o         (install),
      .install_cancel_o  (install_cancel),
      .target_re_o       (target_re),
      .target_raddr_o    (target_raddr),
      .line_err_o        (line_err_o)
  );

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
      delivery_o.islot = target_islot;
      delivery_o.lanes = target_lanes;
      delivery_o.offsets = target_offsets;
      delivery_o.line = drain_line;
      delivery_o.data = line_data;
      delivery_o.error = entry_error;
      delivery_o.lost = target_lost;
      delivery_o.resp = entry_resp;
    end
  end

  // First lookup of each load piece
  //
  // A piece that stalls counts as a miss, and its later decisions are not
  // reported. A killed CTA's piece counts as a hit.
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

  // Write table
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

  // Invalidate handshake
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) inv_done_o <= 1'b0;
    else inv_done_o <= inv_req_i;
  end

  // Occupancy
  always_comb begin
    cta_busy_o = '0;
    if (lookup_valid) cta_busy_o[lookup.cta] = 1'b1;
    if (decide_valid) cta_busy_o[decide.cta] = 1'b1;
  end

  assign empty_o = !lookup_valid && !decide_valid;
  assign idle_o  = empty_o && mshr_valid == '0 && write_empty && drain_idle;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni)
      drain_refetch |-> mshr_valid[drain_mshr] && drain_target == '0)
  else $error("gsc_lsu_l1: refetch of a fill that has served a target");
  assert property (@(posedge clk) disable iff (!rst_ni)
      drain_send |-> mshr_valid[drain_mshr] && drain_line == entry_line &&
      drain_way == entry_way)
  else $error("gsc_lsu_l1: draining line or way out of step with its MSHR");
`endif

endmodule
