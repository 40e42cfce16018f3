// Load-store unit
//
// Groups from the ordered path are checked and dispatched in order, global
// accesses through the coalescer, L1 and AXI master, shared accesses to the
// banked shared memory and shuffles to their own network. All results meet in
// one writeback register toward the slices. The load return also tells
// divergence whether a split-check load hit for only some members.
module gsc_lsu
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    parameter type axi_req_t = gsc_pkg::axi_req_t,
    parameter type axi_rsp_t = gsc_pkg::axi_rsp_t
) (
    input  logic                        clk,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset in their disable condition
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  ord_group_t                  ord_i,
    output logic                        ready_o,
    output logic                        backlog_o,
    input  cta_info_t   [  MaxCtas-1:0] cta_info_i,
    input  kill_t                       kill_i,
    output wb_t         [MaxSlices-1:0] wb_o,
    input  logic        [MaxSlices-1:0] wb_ready_i,
    output warp_vec_t                   mem_pass_o,
    output lsplit_res_t                 lsplit_o,
    output bar_arrive_t                 bar_arrive_o,
    output fault_t                      fault_o,
    input  smem_clear_t                 smem_clear_i,
    output logic                        smem_clear_done_o,
    input  logic                        inv_req_i,
    output logic                        inv_done_o,
    input  ifill_req_t                  fill_req_i,
    output logic                        fill_ready_o,
    output ifill_rsp_t                  fill_rsp_o,
    output axi_req_t                    axi_req_o,
    input  axi_rsp_t                    axi_rsp_i,
    output logic        [  MaxCtas-1:0] cta_busy_o,
    output logic        [  MaxCtas-1:0] kill_req_o,
    output err_evt_t                    err_o,
    output err_evt_t                    line_err_o,
    output err_evt_t                    target_err_o,
    output err_evt_t                    wdata_err_o,
    output err_evt_t                    kill_err_o,
    input  logic        [         15:0] watchdog_limit_i,
    output axi_stall_t                  stall_err_o,
    output logic                        idle_o
);

  // Killed CTAs
  logic [MaxCtas-1:0] killed;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      killed <= '0;
    end else begin
      for (int cta = 0; cta < MaxCtas; cta++) begin
        if (!cta_info_i[cta].valid) killed[cta] <= 1'b0;
      end
      if (kill_i.valid) killed[kill_i.cta] <= 1'b1;
    end
  end

  // Input and dispatch
  logic                     global_valid;
  logic                     global_ready;
  logic                     shared_valid;
  logic                     shared_ready;
  lsu_instr_t               instr;
  logic                     instr_no_lane;
  logic                     shuffle_valid;
  logic                     shuffle_ready;
  group_wb_t                shuffle_result;
  logic                     bar_clear;
  warp_vec_t                input_pass;
  logic                     input_fault_valid;
  logic                     input_fault_ready;
  fault_t                   input_fault;
  logic       [MaxCtas-1:0] input_busy;
  logic                     input_empty;

  gsc_lsu_input u_input (
      .clk            (clk),
      .rst_ni         (rst_ni),
      .ord_i          (ord_i),
      .ready_o        (ready_o),
      .backlog_o      (backlog_o),
      .cta_info_i     (cta_info_i),
      .killed_i       (killed),
      .global_valid_o (global_valid),
      .global_ready_i (global_ready),
      .shared_valid_o (shared_valid),
      .shared_ready_i (shared_ready),
      .instr_o        (instr),
      .instr_no_lane_o(instr_no_lane),
      .shuffle_valid_o(shuffle_valid),
      .shuffle_ready_i(shuffle_ready),
      .shuffle_o      (shuffle_result),
      .bar_clear_i    (bar_clear),
      .bar_arrive_o   (bar_arrive_o),
      .mem_pass_o     (input_pass),
      .fault_valid_o  (input_fault_valid),
      .fault_ready_i  (input_fault_ready),
      .fault_o        (input_fault),
      .cta_busy_o     (input_busy),
      .empty_o        (input_empty)
  );

  // Shared memory
  logic                    smem_wb_valid;
  logic                    smem_wb_ready;
  group_wb_t               smem_wb;
  err_evt_t                smem_err;
  logic                    smem_idle;
  logic      [MaxCtas-1:0] smem_busy;

  gsc_lsu_smem #(
      .Cfg(Cfg)
  ) u_smem (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .instr_valid_i    (shared_valid),
      .instr_ready_o    (shared_ready),
      .instr_i          (instr),
      .cta_info_i       (cta_info_i),
      .killed_i         (killed),
      .smem_clear_i     (smem_clear_i),
      .smem_clear_done_o(smem_clear_done_o),
      .wb_valid_o       (smem_wb_valid),
      .wb_ready_i       (smem_wb_ready),
      .wb_o             (smem_wb),
      .err_o            (smem_err),
      .idle_o           (smem_idle),
      .cta_busy_o       (smem_busy)
  );

  // Global slots and coalescer
  logic                        alloc_ready;
  islot_t                      alloc_islot;
  logic                        coalesce_ready;
  global_instr_t               global_instr;
  logic                        issue;
  islot_t                      issue_islot;
  logic                        issue_last;
  logic                        piece_valid;
  logic                        piece_ready;
  piece_t                      piece;
  logic                        coalesce_empty;
  logic          [MaxCtas-1:0] coalesce_busy;

  assign global_ready = alloc_ready && coalesce_ready;
  assign global_instr = '{
          store: instr.kind == KindGlobalStore,
          islot: alloc_islot,
          cta: instr.cta,
          mask: instr.mask,
          addr: instr.addr,
          data: instr.data
      };

  gsc_lsu_coalesce u_coalesce (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .instr_valid_i(global_valid && alloc_ready),
      .instr_ready_o(coalesce_ready),
      .instr_i      (global_instr),
      .issue_o      (issue),
      .issue_islot_o(issue_islot),
      .issue_last_o (issue_last),
      .piece_valid_o(piece_valid),
      .piece_ready_i(piece_ready),
      .piece_o      (piece),
      .empty_o      (coalesce_empty),
      .cta_busy_o   (coalesce_busy)
  );

  // L1 and write table
  delivery_t                  l1_delivery;
  lookup_t                    l1_lookup;
  lookup_t                    lookup;
  store_done_t                l1_store_done;
  delivery_t                  delivery;
  store_done_t                store_done;
  logic                       read_req_valid;
  logic                       read_req_ready;
  read_req_t                  read_req;
  read_beat_t                 read_beat;
  logic                       write_req_valid;
  logic                       write_req_ready;
  write_req_t                 write_req;
  logic                       b_valid;
  logic         [        1:0] b_resp;
  logic                       b_ready;
  err_evt_t                   l1_err;
  islot_t                     parity_islot;
  warp_t                      parity_warp;
  pc_t                        parity_pc;
  smask_t                     parity_group;
  logic         [MaxCtas-1:0] target_kill;
  wdata_check_t               wdata_check;
  logic                       l1_empty;
  logic                       l1_idle;
  logic         [MaxCtas-1:0] l1_busy;

  gsc_lsu_l1 #(
      .Cfg(Cfg)
  ) u_l1 (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .piece_valid_i    (piece_valid),
      .piece_ready_o    (piece_ready),
      .piece_i          (piece),
      .delivery_o       (l1_delivery),
      .lookup_o         (l1_lookup),
      .store_done_o     (l1_store_done),
      .read_req_valid_o (read_req_valid),
      .read_req_ready_i (read_req_ready),
      .read_req_o       (read_req),
      .read_beat_i      (read_beat),
      .write_req_valid_o(write_req_valid),
      .write_req_ready_i(write_req_ready),
      .write_req_o      (write_req),
      .b_valid_i        (b_valid),
      .b_resp_i         (b_resp),
      .b_ready_o        (b_ready),
      .inv_req_i        (inv_req_i),
      .inv_done_o       (inv_done_o),
      .killed_i         (killed),
      .err_o            (l1_err),
      .parity_islot_o   (parity_islot),
      .parity_warp_i    (parity_warp),
      .parity_pc_i      (parity_pc),
      .parity_group_i   (parity_group),
      .line_err_o       (line_err_o),
      .target_err_o     (target_err_o),
      .target_kill_o    (target_kill),
      .wdata_check_o    (wdata_check),
      .empty_o          (l1_empty),
      .idle_o           (l1_idle),
      .cta_busy_o       (l1_busy)
  );

  // Return register
  //
  // A hit's lookup and delivery reach the load return in the same cycle. The
  // slot of each is also registered one-hot, so the 32 slot counters each read
  // a flop of their own instead of one slot number that fans out to all.
  logic        delivery_valid;
  logic        store_done_valid;
  delivery_t   delivery_q;
  store_done_t store_done_q;
  islot_mask_t delivery_slots;
  islot_mask_t lookup_slots;
  islot_mask_t store_done_slots;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      delivery_valid   <= 1'b0;
      store_done_valid <= 1'b0;
      lookup           <= '0;
      delivery_slots   <= '0;
      lookup_slots     <= '0;
      store_done_slots <= '0;
    end else begin
      delivery_valid   <= l1_delivery.valid;
      store_done_valid <= l1_store_done.valid;
      lookup           <= l1_lookup;
      delivery_slots   <= islot_select(l1_delivery.valid, l1_delivery.islot);
      lookup_slots     <= islot_select(l1_lookup.valid, l1_lookup.islot);
      store_done_slots <= islot_select(l1_store_done.valid, l1_store_done.islot);
    end
  end

  // Return payload, not reset
  always_ff @(posedge clk) begin
    if (l1_delivery.valid) delivery_q <= l1_delivery;
    if (l1_store_done.valid) store_done_q <= l1_store_done;
  end

  always_comb begin
    delivery = delivery_q;
    delivery.valid = delivery_valid;
    store_done = store_done_q;
    store_done.valid = store_done_valid;
  end

  // AXI master
  logic axi_idle;

  gsc_lsu_axi #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .read_req_valid_i (read_req_valid),
      .read_req_ready_o (read_req_ready),
      .read_req_i       (read_req),
      .fill_req_i       (fill_req_i),
      .fill_ready_o     (fill_ready_o),
      .fill_rsp_o       (fill_rsp_o),
      .read_beat_o      (read_beat),
      .write_req_valid_i(write_req_valid),
      .write_req_ready_o(write_req_ready),
      .write_req_i      (write_req),
      .b_valid_o        (b_valid),
      .b_resp_o         (b_resp),
      .b_ready_i        (b_ready),
      .axi_req_o        (axi_req_o),
      .axi_rsp_i        (axi_rsp_i),
      .watchdog_limit_i (watchdog_limit_i),
      .stall_err_o      (stall_err_o),
      .idle_o           (axi_idle)
  );

  // Load return
  logic                    return_wb_valid;
  logic                    return_wb_ready;
  group_wb_t               return_wb;
  logic                    return_wb_drop;
  warp_vec_t               return_pass;
  logic                    return_fault_valid;
  logic                    return_fault_ready;
  fault_t                  return_fault;
  logic                    return_idle;
  logic      [MaxCtas-1:0] return_busy;
  err_evt_t                return_err;
  logic                    return_err_ready;
  logic      [MaxCtas-1:0] return_kill_req;
  warp_t                   wdata_warp;
  pc_t                     wdata_pc;

  gsc_lsu_return u_return (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .alloc_i           (global_valid && global_ready),
      .alloc_ready_o     (alloc_ready),
      .alloc_islot_o     (alloc_islot),
      .instr_i           (instr),
      .instr_no_lane_i   (instr_no_lane),
      .issue_i           (issue),
      .issue_islot_i     (issue_islot),
      .issue_last_i      (issue_last),
      .lookup_i          (lookup),
      .delivery_i        (delivery),
      .store_done_i      (store_done),
      .lookup_slots_i    (lookup_slots),
      .delivery_slots_i  (delivery_slots),
      .store_done_slots_i(store_done_slots),
      .killed_i          (killed),
      .wb_valid_o        (return_wb_valid),
      .wb_ready_i        (return_wb_ready),
      .wb_o              (return_wb),
      .wb_drop_o         (return_wb_drop),
      .mem_pass_o        (return_pass),
      .lsplit_o          (lsplit_o),
      .fault_valid_o     (return_fault_valid),
      .fault_ready_i     (return_fault_ready),
      .fault_o           (return_fault),
      .err_o             (return_err),
      .err_ready_i       (return_err_ready),
      .kill_req_o        (return_kill_req),
      .info_islot_i      (wdata_check.islot),
      .info_warp_o       (wdata_warp),
      .info_pc_o         (wdata_pc),
      .l1_islot_i        (parity_islot),
      .l1_warp_o         (parity_warp),
      .l1_pc_o           (parity_pc),
      .l1_group_o        (parity_group),
      .idle_o            (return_idle),
      .cta_busy_o        (return_busy)
  );

  // Barrier clear
  assign bar_clear = smem_idle && coalesce_empty && l1_empty;

  // Writeback register
  logic      wb_busy;
  smask_t    wb_pending;
  /* verilator lint_off UNUSEDSIGNAL */
  // Member slices are tracked in wb_pending once the result is taken
  group_wb_t wb_hold;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      wb_free;
  logic      wb_take;
  group_wb_t wb_next;

  // Writeback priority
  assign wb_free = !wb_busy || (wb_pending & ~wb_ready_i) == '0 || killed[wb_hold.cta];
  assign return_wb_ready = wb_free;
  assign smem_wb_ready = wb_free && !return_wb_valid;
  assign shuffle_ready = wb_free && !return_wb_valid && !smem_wb_valid;
  assign wb_take = wb_free && (return_wb_valid || smem_wb_valid || shuffle_valid);
  assign wb_next = return_wb_valid ? return_wb : smem_wb_valid ? smem_wb : shuffle_result;

  // Dropped load result
  logic wb_next_drop;

  assign wb_next_drop = return_wb_valid && return_wb_drop;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_busy <= 1'b0;
      wb_pending <= '0;
    end else if (wb_free) begin
      wb_busy <= wb_take && !killed[wb_next.cta] && !wb_next_drop;
      wb_pending <= (wb_take && !killed[wb_next.cta] && !wb_next_drop) ? wb_next.group : '0;
    end else begin
      wb_pending <= wb_pending & ~wb_ready_i;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_free && wb_take) wb_hold <= wb_next;
  end

  // Slice ports
  always_comb begin
    for (int slice = 0; slice < MaxSlices; slice++) begin
      wb_o[slice].valid = wb_busy && wb_pending[slice] && !killed[wb_hold.cta];
      wb_o[slice].slot = wb_hold.slot;
      wb_o[slice].cta = wb_hold.cta;
      wb_o[slice].rd = wb_hold.rd;
      wb_o[slice].mask = wb_hold.mask[slice*Lanes+:Lanes];
      wb_o[slice].data = wb_hold.data[slice*Lanes+:Lanes];
      wb_o[slice].sb_clear = 1'b1;
    end
  end

  // Faults, address check first
  assign input_fault_ready  = 1'b1;
  assign return_fault_ready = !input_fault_valid;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_o <= '0;
      mem_pass_o <= '0;
    end else begin
      fault_o <= input_fault_valid ? input_fault : return_fault;
      mem_pass_o <= input_pass | return_pass;
    end
  end

  // Error event priority
  err_evt_t err_held;
  err_evt_t return_err_q;
  logic     return_err_take;

  assign return_err_ready = !return_err_q.valid;
  assign return_err_take  = !smem_err.valid && !err_held.valid && !l1_err.valid;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
      err_held <= '0;
      return_err_q <= '0;
    end else begin
      if (smem_err.valid) begin
        err_o <= smem_err;
        if (l1_err.valid) err_held <= l1_err;
      end else if (err_held.valid) begin
        err_o <= err_held;
        err_held <= l1_err;
      end else if (l1_err.valid) begin
        err_o <= l1_err;
      end else begin
        err_o <= return_err_q;
      end
      if (!return_err_q.valid) return_err_q <= return_err;
      else if (return_err_take) return_err_q <= '0;
    end
  end

  // Write data record
  //
  // The store's slot stays allocated until its pieces retire, which is after
  // the check, so its group and PC are still there.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_err_o <= '0;
    end else begin
      wdata_err_o <= '0;
      if (wdata_check.valid) begin
        wdata_err_o.valid <= 1'b1;
        wdata_err_o.irq <= wdata_check.uncorrected;
        wdata_err_o.rec.cls <= wdata_check.uncorrected ? ErrWdataUncorrected : ErrWdataCorrected;
        wdata_err_o.rec.warp <= wdata_warp;
        wdata_err_o.rec.cta <= wdata_check.cta;
        wdata_err_o.rec.syndrome <= wdata_check.syndrome;
        wdata_err_o.rec.pc <= wdata_pc;
        wdata_err_o.rec.addr <= wdata_check.location;
      end
    end
  end

  // Kill requests
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_req_o <= '0;
    end else begin
      kill_req_o <= return_kill_req | target_kill;
      if (smem_err.valid && smem_err.irq) kill_req_o[smem_err.rec.cta] <= 1'b1;
      if (wdata_check.valid && wdata_check.uncorrected) kill_req_o[wdata_check.cta] <= 1'b1;
    end
  end

  // Kill records
  //
  // Records go toward the CTA's first error, one per cycle. The target and
  // write data records wait a cycle behind the merged record, and a second
  // one of a source in that wait replaces the first, which only costs the
  // first-error field of a CTA that is being killed twice.
  err_evt_t kill_target_q;
  err_evt_t kill_wdata_q;
  logic     kill_main;

  assign kill_main = err_o.valid && err_o.irq;

  always_comb begin
    kill_err_o = '0;
    if (kill_main) kill_err_o = err_o;
    else if (kill_target_q.valid) kill_err_o = kill_target_q;
    else if (kill_wdata_q.valid) kill_err_o = kill_wdata_q;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      kill_target_q <= '0;
      kill_wdata_q  <= '0;
    end else begin
      if (target_err_o.valid && target_err_o.irq) kill_target_q <= target_err_o;
      else if (!kill_main) kill_target_q.valid <= 1'b0;
      if (wdata_err_o.valid && wdata_err_o.irq) kill_wdata_q <= wdata_err_o;
      else if (!kill_main && !kill_target_q.valid) kill_wdata_q.valid <= 1'b0;
    end
  end

  // Occupancy
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cta_busy_o <= '0;
      idle_o <= 1'b1;
    end else begin
      cta_busy_o <= input_busy | smem_busy | coalesce_busy | l1_busy | return_busy;
      if (wb_busy) cta_busy_o[wb_hold.cta] <= 1'b1;
      idle_o <= input_empty && smem_idle && coalesce_empty && l1_idle && return_idle &&
          axi_idle && !wb_busy;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) !wb_free |=> wb_busy || killed[wb_hold.cta])
  else $error("gsc_lsu: writeback withdrawn");
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(
      {
        smem_wb_valid && smem_wb_ready,
        shuffle_valid && shuffle_ready,
        return_wb_valid && return_wb_ready
      }
  ))
  else $error("gsc_lsu: two writebacks taken at once");
  assert property (@(posedge clk) disable iff (!rst_ni) !(input_fault_valid && return_fault_valid
      && return_fault_ready))
  else $error("gsc_lsu: two faults in one cycle");
`endif

endmodule
