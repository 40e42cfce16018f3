// Global instruction slots and load return
//
// Every global load or store holds a slot until its last piece is in, and
// load pieces are kept in one SECDED RAM per lane. A load is written back once
// all pieces are in without error, but a split-check load writes back each
// member as soon as its own pieces are in. An AXI error raises the fault, and
// an uncorrectable lane drops the result and asks for a kill of the CTA.
module gsc_lsu_return
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_ni,
    input  logic                      alloc_i,
    output logic                      alloc_ready_o,
    output islot_t                    alloc_islot_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Lane addresses and data stay with the coalescer
    input  lsu_instr_t                instr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      instr_no_lane_i,
    input  logic                      issue_i,
    input  islot_t                    issue_islot_i,
    input  logic                      issue_last_i,
    input  lookup_t                   lookup_i,
    input  delivery_t                 delivery_i,
    input  store_done_t               store_done_i,
    input  islot_mask_t               lookup_slots_i,
    input  islot_mask_t               delivery_slots_i,
    input  islot_mask_t               store_done_slots_i,
    input  logic        [MaxCtas-1:0] killed_i,
    output logic                      wb_valid_o,
    input  logic                      wb_ready_i,
    output group_wb_t                 wb_o,
    output logic                      wb_drop_o,
    output warp_vec_t                 mem_pass_o,
    output lsplit_res_t               lsplit_o,
    output logic                      fault_valid_o,
    input  logic                      fault_ready_i,
    output fault_t                    fault_o,
    output err_evt_t                  err_o,
    input  logic                      err_ready_i,
    output logic        [MaxCtas-1:0] kill_req_o,
    input  islot_t                    info_islot_i,
    output warp_t                     info_warp_o,
    output pc_t                       info_pc_o,
    input  islot_t                    l1_islot_i,
    output warp_t                     l1_warp_o,
    output pc_t                       l1_pc_o,
    output smask_t                    l1_group_o,
    output logic                      idle_o,
    output logic        [MaxCtas-1:0] cta_busy_o
);

  localparam int unsigned PendingBits = $clog2(GroupLanes + 1);

  typedef logic [InstrSlots-1:0] smask_slots_t;

  // Slot state
  smask_slots_t                                   slot_valid;
  smask_slots_t                                   slot_store;
  smask_slots_t                                   slot_precise;
  smask_slots_t                                   slot_issued;
  smask_slots_t                                   slot_error;
  smask_slots_t                                   slot_lsplit;
  smask_slots_t                                   slot_owed;
  smask_slots_t                                   slot_lost;
  smask_t       [InstrSlots-1:0]                  slot_finished;
  smask_t       [InstrSlots-1:0]                  slot_failed;
  logic         [InstrSlots-1:0][PendingBits-1:0] slot_pending;
  logic         [InstrSlots-1:0][  MaxSlices-1:0] member_clear;
  cta_t         [InstrSlots-1:0]                  slot_cta;
  slot_t        [InstrSlots-1:0]                  slot_warp;
  smask_t       [InstrSlots-1:0]                  slot_group;
  reg_t         [InstrSlots-1:0]                  slot_rd;
  pc_t          [InstrSlots-1:0]                  slot_pc;
  gmask_t       [InstrSlots-1:0]                  slot_mask;
  addr_t        [InstrSlots-1:0]                  slot_error_addr;
  lane_t        [InstrSlots-1:0]                  slot_error_lane;
  logic         [InstrSlots-1:0][            1:0] slot_error_resp;

  // Stage wiring
  smask_slots_t                                   read_mask;
  logic                                           read_release;
  logic                                           read_advance;
  logic                                           done_any;
  islot_t                                         done_slot;
  logic                                           done_writeback;
  logic                                           done_fault;
  smask_t                                         done_members;
  gmask_t                                         done_lanes;
  logic                                           done_last;
  logic                                           done_pass;
  smask_t                                         done_group;
  slot_t                                          done_warp;
  cta_t                                           done_cta;
  code_t        [GroupLanes-1:0]                  lane_code;
  logic                                           finish_accept;
  smask_slots_t                                   finish_mask;
  islot_t                                         finish_slot;
  smask_t                                         finish_members;
  logic                                           finish_release;
  logic                                           wb_done;

  // Allocation
  always_comb begin
    alloc_islot_o = '0;
    for (int index = InstrSlots - 1; index >= 0; index--) begin
      if (!slot_valid[index]) alloc_islot_o = islot_t'(index);
    end
  end

  // A split-check load with no lane is decided at allocation. Allocation waits
  // when a last piece decides in the same cycle, because only one decision can
  // leave per cycle. The input registers the no-lane test, so that this ready
  // toward the input does not wait for a compare of the input's own mask.
  logic empty_decide;
  logic lookup_decide;

  assign empty_decide  = instr_i.lsplit && instr_no_lane_i;
  assign lookup_decide = lookup_i.valid && lookup_i.last;
  assign alloc_ready_o = slot_valid != '1 && !(empty_decide && lookup_decide);

  // Piece counting
  lane_t  delivery_lane;
  logic   delivery_error;
  smask_t delivery_members;
  smask_t lookup_members;

  assign delivery_lane = first_lane(delivery_i.lanes);
  assign delivery_error = delivery_i.valid && delivery_i.error;
  assign delivery_members = lane_members(delivery_i.lanes);
  assign lookup_members = lane_members(lookup_i.lanes);

  gsc_lsu_return_count u_count (
      .clk               (clk),
      .rst_ni            (rst_ni),
      .issue_i           (issue_i),
      .issue_islot_i     (issue_islot_i),
      .lookup_i          (lookup_i),
      .delivery_i        (delivery_i),
      .lookup_slots_i    (lookup_slots_i),
      .delivery_slots_i  (delivery_slots_i),
      .store_done_slots_i(store_done_slots_i),
      .alloc_i           (alloc_i),
      .alloc_islot_i     (alloc_islot_o),
      .slot_pending_o    (slot_pending),
      .member_clear_o    (member_clear)
  );

  // Load-split decision
  smask_t lookup_missed;
  smask_t missed_members;
  smask_t hit_members;
  logic   lookup_split;

  assign missed_members = lookup_missed | (lookup_i.miss ? lookup_members : '0);
  assign hit_members = lane_members(slot_mask[lookup_i.islot]) & ~missed_members;
  assign lookup_split = hit_members != '0 && missed_members != '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_missed <= '0;
      lsplit_o <= '0;
    end else begin
      if (lookup_decide) lookup_missed <= '0;
      else if (lookup_i.valid) lookup_missed <= missed_members;

      lsplit_o <= '0;
      if (lookup_decide) begin
        lsplit_o.valid <= slot_lsplit[lookup_i.islot] && !killed_i[slot_cta[lookup_i.islot]];
        lsplit_o.slot  <= slot_warp[lookup_i.islot];
        lsplit_o.group <= slot_group[lookup_i.islot];
        lsplit_o.cta   <= slot_cta[lookup_i.islot];
        lsplit_o.split <= lookup_split;
      end else if (alloc_i && empty_decide) begin
        lsplit_o.valid <= !killed_i[instr_i.cta];
        lsplit_o.slot  <= instr_i.slot;
        lsplit_o.group <= instr_i.group;
        lsplit_o.cta   <= instr_i.cta;
      end
    end
  end

  // Pick and read stage
  gsc_lsu_return_read u_read (
      .clk             (clk),
      .rst_ni          (rst_ni),
      .slot_valid_i    (slot_valid),
      .slot_store_i    (slot_store),
      .slot_precise_i  (slot_precise),
      .slot_issued_i   (slot_issued),
      .slot_error_i    (slot_error),
      .slot_lsplit_i   (slot_lsplit),
      .slot_owed_i     (slot_owed),
      .slot_lost_i     (slot_lost),
      .slot_finished_i (slot_finished),
      .slot_failed_i   (slot_failed),
      .slot_pending_i  (slot_pending),
      .member_clear_i  (member_clear),
      .slot_cta_i      (slot_cta),
      .slot_warp_i     (slot_warp),
      .slot_group_i    (slot_group),
      .slot_mask_i     (slot_mask),
      .killed_i        (killed_i),
      .finish_mask_i   (finish_mask),
      .finish_accept_i (finish_accept),
      .read_mask_o     (read_mask),
      .read_release_o  (read_release),
      .read_advance_o  (read_advance),
      .done_any_o      (done_any),
      .done_slot_o     (done_slot),
      .done_writeback_o(done_writeback),
      .done_fault_o    (done_fault),
      .done_members_o  (done_members),
      .done_lanes_o    (done_lanes),
      .done_last_o     (done_last),
      .done_pass_o     (done_pass),
      .done_group_o    (done_group),
      .done_warp_o     (done_warp),
      .done_cta_o      (done_cta)
  );

  // Per-lane load buffers
  logic lane_read;

  // We read the row every cycle, whether or not the finish stage frees, to
  // keep the write-queue ready off the read enable of 32 macros.
  assign lane_read = done_any && done_writeback;

  for (genvar lane = 0; lane < GroupLanes; lane++) begin : g_lane
    code_t lane_wcode;

    gsc_secded_enc u_enc (
        .data_i(delivery_i.data[delivery_i.offsets[lane]*WordBits+:WordBits]),
        .code_o(lane_wcode)
    );

    gsc_ram_1r1w #(
        .Depth(InstrSlots),
        .Width(CodeBits)
    ) u_buffer (
        .clk    (clk),
        .re_i   (lane_read),
        .raddr_i(done_slot),
        .rdata_o(lane_code[lane]),
        .we_i   (delivery_i.valid && delivery_i.lanes[lane] && !delivery_i.lost),
        .waddr_i(delivery_i.islot),
        .wdata_i(lane_wcode)
    );
  end

  // Finish stage
  gsc_lsu_return_finish u_finish (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .read_release_i   (read_release),
      .read_advance_i   (read_advance),
      .read_mask_i      (read_mask),
      .done_any_i       (done_any),
      .done_slot_i      (done_slot),
      .done_writeback_i (done_writeback),
      .done_fault_i     (done_fault),
      .done_members_i   (done_members),
      .done_lanes_i     (done_lanes),
      .done_last_i      (done_last),
      .done_pass_i      (done_pass),
      .done_group_i     (done_group),
      .done_warp_i      (done_warp),
      .done_cta_i       (done_cta),
      .lane_code_i      (lane_code),
      .slot_store_i     (slot_store),
      .slot_precise_i   (slot_precise),
      .slot_lsplit_i    (slot_lsplit),
      .slot_cta_i       (slot_cta),
      .slot_warp_i      (slot_warp),
      .slot_group_i     (slot_group),
      .slot_rd_i        (slot_rd),
      .slot_pc_i        (slot_pc),
      .slot_error_addr_i(slot_error_addr),
      .slot_error_lane_i(slot_error_lane),
      .slot_error_resp_i(slot_error_resp),
      .killed_i         (killed_i),
      .finish_accept_o  (finish_accept),
      .finish_mask_o    (finish_mask),
      .finish_slot_o    (finish_slot),
      .finish_members_o (finish_members),
      .finish_release_o (finish_release),
      .wb_done_o        (wb_done),
      .wb_valid_o       (wb_valid_o),
      .wb_ready_i       (wb_ready_i),
      .wb_o             (wb_o),
      .wb_drop_o        (wb_drop_o),
      .mem_pass_o       (mem_pass_o),
      .fault_valid_o    (fault_valid_o),
      .fault_ready_i    (fault_ready_i),
      .fault_o          (fault_o),
      .err_o            (err_o),
      .err_ready_i      (err_ready_i),
      .kill_req_o       (kill_req_o)
  );

  // Failed pieces
  //
  // The record names the lowest lane in a failed line, so it does not depend
  // on the order in which lines return. We register the failed piece before
  // each slot compares lanes, to keep the lane pick and the slot read off one
  // path. The fault reads the record three cycles after the piece at the
  // earliest.
  typedef struct packed {
    islot_t     islot;
    lane_t      lane;
    addr_t      addr;
    logic [1:0] resp;
  } failure_t;

  logic     load_failed;
  logic     store_failed;
  failure_t load_failure;
  failure_t store_failure;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      load_failed  <= 1'b0;
      store_failed <= 1'b0;
    end else begin
      load_failed  <= delivery_error;
      store_failed <= store_done_i.valid && axi_error(store_done_i.resp);
    end
  end

  // Failure payload
  always_ff @(posedge clk) begin
    load_failure.islot  <= delivery_i.islot;
    load_failure.lane   <= delivery_lane;
    load_failure.addr   <= {delivery_i.line, delivery_i.offsets[delivery_lane], 2'b00};
    load_failure.resp   <= delivery_i.resp;
    store_failure.islot <= store_done_i.islot;
    store_failure.lane  <= store_done_i.lane;
    store_failure.addr  <= store_done_i.addr;
    store_failure.resp  <= store_done_i.resp;
  end

  // Slot bookkeeping
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid    <= '0;
      slot_issued   <= '0;
      slot_error    <= '0;
      slot_lsplit   <= '0;
      slot_owed     <= '0;
      slot_lost     <= '0;
      slot_finished <= '0;
      slot_failed   <= '0;
    end else begin
      for (int index = 0; index < InstrSlots; index++) begin
        if (issue_i && issue_last_i && issue_islot_i == islot_t'(index)) slot_issued[index] <= 1'b1;
      end
      // Returned pieces, by the one-hot slots
      for (int index = 0; index < InstrSlots; index++) begin
        if (lookup_slots_i[index] && lookup_i.last) slot_owed[index] <= 1'b0;
        if (delivery_slots_i[index] && delivery_i.lost) slot_lost[index] <= 1'b1;
        if (delivery_slots_i[index] && delivery_i.error) begin
          slot_error[index]  <= 1'b1;
          slot_failed[index] <= slot_failed[index] | delivery_members;
        end
        if (store_done_slots_i[index] && axi_error(store_done_i.resp)) slot_error[index] <= 1'b1;
      end
      if (wb_done) slot_finished[finish_slot] <= slot_finished[finish_slot] | finish_members;
      if (read_release) slot_valid[done_slot] <= 1'b0;
      if (finish_release) slot_valid[finish_slot] <= 1'b0;
      // New slot
      if (alloc_i) begin
        slot_valid[alloc_islot_o]    <= 1'b1;
        slot_issued[alloc_islot_o]   <= instr_no_lane_i;
        slot_error[alloc_islot_o]    <= 1'b0;
        slot_lsplit[alloc_islot_o]   <= instr_i.lsplit;
        slot_owed[alloc_islot_o]     <= instr_i.lsplit && !instr_no_lane_i;
        slot_lost[alloc_islot_o]     <= 1'b0;
        slot_finished[alloc_islot_o] <= '0;
        slot_failed[alloc_islot_o]   <= '0;
      end
    end
  end

  // Slot payload and error record
  always_ff @(posedge clk) begin
    if (alloc_i) begin
      slot_store[alloc_islot_o] <= instr_i.kind == KindGlobalStore;
      slot_precise[alloc_islot_o] <= instr_i.precise;
      slot_cta[alloc_islot_o] <= instr_i.cta;
      slot_warp[alloc_islot_o] <= instr_i.slot;
      slot_group[alloc_islot_o] <= instr_i.group;
      slot_rd[alloc_islot_o] <= instr_i.rd;
      slot_pc[alloc_islot_o] <= instr_i.pc;
      slot_mask[alloc_islot_o] <= instr_i.mask;
    end
    // Lowest failing lane
    for (int index = 0; index < InstrSlots; index++) begin
      if (alloc_i && alloc_islot_o == islot_t'(index)) begin
        slot_error_lane[index] <= '1;
      end else if (load_failed && load_failure.islot == islot_t'(index) &&
                   load_failure.lane <= slot_error_lane[index]) begin
        slot_error_addr[index] <= load_failure.addr;
        slot_error_lane[index] <= load_failure.lane;
        slot_error_resp[index] <= load_failure.resp;
      end else if (store_failed && store_failure.islot == islot_t'(index) &&
                   store_failure.lane <= slot_error_lane[index]) begin
        slot_error_addr[index] <= store_failure.addr;
        slot_error_lane[index] <= store_failure.lane;
        slot_error_resp[index] <= store_failure.resp;
      end
    end
  end

  // Write data record lookup
  assign info_warp_o = warp_id(group_base(slot_group[info_islot_i]), slot_warp[info_islot_i]);
  assign info_pc_o = slot_pc[info_islot_i];

  // Parity record lookup
  assign l1_warp_o = warp_id(group_base(slot_group[l1_islot_i]), slot_warp[l1_islot_i]);
  assign l1_pc_o = slot_pc[l1_islot_i];
  assign l1_group_o = slot_group[l1_islot_i];

  // Busy CTAs
  always_comb begin
    cta_busy_o = '0;
    for (int index = 0; index < InstrSlots; index++) begin
      if (slot_valid[index]) cta_busy_o[slot_cta[index]] = 1'b1;
    end
    if (lsplit_o.valid) cta_busy_o[lsplit_o.cta] = 1'b1;
  end

  assign idle_o = slot_valid == '0;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni)
      lookup_i.valid |-> slot_valid[lookup_i.islot] && !slot_store[lookup_i.islot])
  else $error("gsc_lsu_return: lookup for a slot that holds no load");
  assert property (@(posedge clk) disable iff (!rst_ni)
      lookup_decide |-> !slot_lsplit[lookup_i.islot] || slot_owed[lookup_i.islot])
  else $error("gsc_lsu_return: second decision for one load");
  assert property (@(posedge clk) disable iff (!rst_ni) fault_valid_o |->
      !(load_failed && load_failure.islot == finish_slot) &&
      !(store_failed && store_failure.islot == finish_slot))
  else $error("gsc_lsu_return: fault raised before its record was written");
  assert property (@(posedge clk) disable iff (!rst_ni)
      alloc_i |-> instr_no_lane_i == (instr_i.mask == '0))
  else $error("gsc_lsu_return: no-lane flag differs from the allocated mask");
  assert property (@(posedge clk) disable iff (!rst_ni) alloc_i |-> alloc_ready_o)
  else $error("gsc_lsu_return: allocation with no free slot");
  assert property (@(posedge clk) disable iff (!rst_ni)
      delivery_i.valid |-> slot_valid[delivery_i.islot] && slot_pending[delivery_i.islot] != '0)
  else $error("gsc_lsu_return: delivery for a slot with no piece outstanding");
  assert property (@(posedge clk) disable iff (!rst_ni)
      store_done_i.valid |-> slot_valid[store_done_i.islot] &&
      slot_pending[store_done_i.islot] != '0)
  else $error("gsc_lsu_return: write response for a slot with no piece outstanding");
  assert property (@(posedge clk) disable iff (!rst_ni)
      issue_i |-> slot_valid[issue_islot_i] && !slot_issued[issue_islot_i])
  else $error("gsc_lsu_return: piece for a closed slot");
`endif

endmodule
