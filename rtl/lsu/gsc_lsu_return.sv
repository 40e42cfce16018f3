// Global instruction slots and load return. Every global load or store holds
// a slot until its last piece is in, and load pieces are kept in one SECDED RAM
// per lane. A load is written back once all pieces are in without error, but a
// split-check load writes back each member as soon as its own pieces are in.
// An AXI error raises the fault, and an uncorrectable lane drops the result and
// asks for a kill of the CTA.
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
    input  logic                      issue_i,
    input  islot_t                    issue_islot_i,
    input  logic                      issue_last_i,
    input  lookup_t                   lookup_i,
    input  delivery_t                 delivery_i,
    input  store_done_t               store_done_i,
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
  localparam int unsigned MemberBits = $clog2(Lanes + 1);

  typedef logic [InstrSlots-1:0] smask_slots_t;

  typedef enum logic [1:0] {
    FinishIdle,
    FinishWriteback,
    FinishFault
  } finish_e;

  typedef enum logic [1:0] {
    ReadRelease,
    ReadWriteback,
    ReadFault
  } read_action_e;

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
  cta_t         [InstrSlots-1:0]                  slot_cta;
  slot_t        [InstrSlots-1:0]                  slot_warp;
  smask_t       [InstrSlots-1:0]                  slot_group;
  reg_t         [InstrSlots-1:0]                  slot_rd;
  pc_t          [InstrSlots-1:0]                  slot_pc;
  gmask_t       [InstrSlots-1:0]                  slot_mask;
  addr_t        [InstrSlots-1:0]                  slot_error_addr;
  lane_t        [InstrSlots-1:0]                  slot_error_lane;
  logic         [InstrSlots-1:0][            1:0] slot_error_resp;

  smask_slots_t                                   read_mask;
  smask_slots_t                                   finish_mask;
  finish_e                                        finish_state;
  islot_t                                         finish_slot;
  smask_t                                         finish_members;
  gmask_t                                         finish_lanes;
  logic                                           finish_last;
  cta_t                                           finish_cta;
  logic                                           finish_free;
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
  // leave per cycle.
  logic empty_decide;
  logic lookup_decide;

  assign empty_decide = instr_i.lsplit && instr_i.mask == '0;
  assign lookup_decide = lookup_i.valid && lookup_i.last;
  assign alloc_ready_o = slot_valid != '1 && !(empty_decide && lookup_decide);

  // Piece counting
  logic  [InstrSlots-1:0][PendingBits-1:0] pending_next;
  lane_t                                   delivery_lane;
  logic                                    delivery_error;
  smask_t                                  delivery_members;
  smask_t                                  lookup_members;

  assign delivery_lane = first_lane(delivery_i.lanes);
  assign delivery_error = delivery_i.valid && delivery_i.error;
  assign delivery_members = lane_members(delivery_i.lanes);
  assign lookup_members = lane_members(lookup_i.lanes);

  // The delivery's valid bit comes late from the L1's hit test, so the count
  // without it and one less are formed first and the delivery only selects
  logic [InstrSlots-1:0][PendingBits-1:0] pending_kept;
  logic [InstrSlots-1:0][PendingBits-1:0] pending_delivered;

  always_comb begin
    for (int index = 0; index < InstrSlots; index++) begin
      pending_kept[index] = slot_pending[index];
      if (issue_i && issue_islot_i == islot_t'(index)) pending_kept[index] += 1'b1;
      if (store_done_i.valid && store_done_i.islot == islot_t'(index)) pending_kept[index] -= 1'b1;
      pending_delivered[index] = pending_kept[index] - 1'b1;
      pending_next[index] = (delivery_i.valid && delivery_i.islot == islot_t'(index)) ?
          pending_delivered[index] : pending_kept[index];
    end
  end

  // Outstanding pieces per member
  //
  // The count is complete only after the last piece's lookup, which is when
  // the decision is made.
  logic [InstrSlots-1:0][MaxSlices-1:0][MemberBits-1:0] member_pending;
  logic [InstrSlots-1:0][MaxSlices-1:0]                 member_clear;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      member_pending <= '0;
    end else begin
      for (int index = 0; index < InstrSlots; index++) begin
        for (int slice = 0; slice < MaxSlices; slice++) begin
          member_pending[index][slice] <= member_pending[index][slice] +
              MemberBits'(lookup_i.valid && lookup_i.islot == islot_t'(index) &&
                          lookup_members[slice]) -
              MemberBits'(delivery_i.valid && delivery_i.islot == islot_t'(index) &&
                          delivery_members[slice]);
        end
      end
    end
  end

  // Members with nothing outstanding
  always_comb begin
    for (int index = 0; index < InstrSlots; index++) begin
      for (int slice = 0; slice < MaxSlices; slice++) begin
        member_clear[index][slice] = member_pending[index][slice] == '0;
      end
    end
  end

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
        lsplit_o.slot <= slot_warp[lookup_i.islot];
        lsplit_o.group <= slot_group[lookup_i.islot];
        lsplit_o.cta <= slot_cta[lookup_i.islot];
        lsplit_o.split <= lookup_split;
      end else if (alloc_i && empty_decide) begin
        lsplit_o.valid <= !killed_i[instr_i.cta];
        lsplit_o.slot <= instr_i.slot;
        lsplit_o.group <= instr_i.group;
        lsplit_o.cta <= instr_i.cta;
      end
    end
  end

  // Completion
  //
  // A split-check load finishes member by member once its decision has left,
  // clean members first and failed members when the whole load is in. The
  // pick, read and finish stages finish one load per cycle. The pick works out
  // all that later stages need through a one-hot mux, so no later stage
  // decodes the slot number.
  smask_slots_t                  whole_slots;
  smask_slots_t                  dead_slots;
  smask_t       [InstrSlots-1:0] ready_members;
  smask_slots_t                  done_slots;
  smask_slots_t                  pick_slots;
  smask_slots_t                  pick_first;
  islot_t                        pick_slot;
  logic                          pick_valid;

  always_comb begin
    for (int index = 0; index < InstrSlots; index++) begin
      whole_slots[index] = slot_valid[index] && slot_issued[index] && slot_pending[index] == '0 &&
          !slot_owed[index];
      // A slot that lost a piece to a failed target row is released like a
      // killed one, since its CTA's kill is on the way
      dead_slots[index] = killed_i[slot_cta[index]] || slot_lost[index];
      ready_members[index] = slot_group[index] & ~slot_finished[index] & ~slot_failed[index] &
          member_clear[index];
      done_slots[index] = (whole_slots[index] || (slot_valid[index] && slot_lsplit[index] &&
          !slot_owed[index] && !dead_slots[index] && ready_members[index] != '0));
    end
    pick_slots = done_slots & ~read_mask & ~finish_mask;
    pick_first = pick_slots & (~pick_slots + 1'b1);
    pick_slot = '0;
    for (int index = InstrSlots - 1; index >= 0; index--) begin
      if (pick_slots[index]) pick_slot = islot_t'(index);
    end
  end

  // Picked slot
  logic   pick_whole;
  logic   pick_killed;
  logic   pick_lsplit;
  logic   pick_error;
  logic   pick_store;
  logic   pick_precise;
  smask_t pick_ready;
  smask_t pick_group;
  smask_t pick_finished;
  gmask_t pick_mask;
  slot_t  pick_warp;
  cta_t   pick_cta;

  always_comb begin
    pick_whole = (pick_first & whole_slots) != '0;
    pick_killed = (pick_first & dead_slots) != '0;
    pick_lsplit = (pick_first & slot_lsplit) != '0;
    pick_error = (pick_first & slot_error) != '0;
    pick_store = (pick_first & slot_store) != '0;
    pick_precise = (pick_first & slot_precise) != '0;
    pick_ready = '0;
    pick_group = '0;
    pick_finished = '0;
    pick_mask = '0;
    pick_warp = '0;
    pick_cta = '0;
    for (int index = 0; index < InstrSlots; index++) begin
      if (pick_first[index]) begin
        pick_ready |= ready_members[index];
        pick_group |= slot_group[index];
        pick_finished |= slot_finished[index];
        pick_mask |= slot_mask[index];
        pick_warp |= slot_warp[index];
        pick_cta |= slot_cta[index];
      end
    end
  end

  // Action of the picked slot
  read_action_e pick_action;
  smask_t       pick_members;
  logic         pick_last;
  logic         pick_pass;

  always_comb begin
    pick_action = ReadRelease;
    pick_members = pick_group;
    pick_last = 1'b1;
    pick_pass = 1'b0;
    if (pick_killed) begin
      pick_action = ReadRelease;
    end else if (pick_lsplit) begin
      if (pick_ready != '0) begin
        pick_action = ReadWriteback;
        pick_members = pick_ready;
        pick_last = (pick_group & ~pick_finished & ~pick_ready) == '0;
      end else begin
        // Only failed members are left. With precise mode off the whole
        // issuing group halts, as for any other load.
        pick_action = ReadFault;
        pick_members = pick_precise ? pick_group & ~pick_finished : pick_group;
      end
    end else if (pick_error) begin
      pick_action = ReadFault;
    end else if (!pick_store) begin
      pick_action = ReadWriteback;
    end else begin
      pick_pass = pick_precise;
    end
  end

  // A dead slot that is not whole waits for its last piece
  assign pick_valid = pick_slots != '0 && !(pick_killed && !pick_whole);

  // Read stage
  logic         done_any;
  islot_t       done_slot;
  read_action_e done_action;
  smask_t       done_members;
  gmask_t       done_lanes;
  logic         done_last;
  logic         done_pass;
  smask_t       done_group;
  slot_t        done_warp;
  cta_t         done_cta;
  logic         read_take;
  logic         read_release;
  logic         read_advance;
  logic         finish_accept;

  assign finish_accept = finish_state == FinishIdle || finish_free;
  assign read_release = done_any && done_action == ReadRelease;
  assign read_advance = done_any && done_action != ReadRelease && finish_accept;
  assign read_take = !done_any || read_release || finish_accept;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      done_any  <= 1'b0;
      read_mask <= '0;
    end else if (read_take) begin
      done_any  <= pick_valid;
      read_mask <= pick_valid ? pick_first : '0;
    end
  end

  // Read stage payload
  always_ff @(posedge clk) begin
    if (read_take) begin
      done_slot    <= pick_slot;
      done_action  <= pick_action;
      done_members <= pick_members;
      done_lanes   <= pick_mask & member_lanes(pick_members);
      done_last    <= pick_last;
      done_pass    <= pick_pass;
      done_group   <= pick_group;
      done_warp    <= pick_warp;
      done_cta     <= pick_cta;
    end
  end

  // Per-lane load buffers
  logic    lane_read;
  logic    read_fresh;
  code_t   [GroupLanes-1:0] lane_code;
  code_t   [GroupLanes-1:0] hold_code;
  code_t   [GroupLanes-1:0] finish_code;
  glanes_t lane_data;
  gmask_t  lane_single;
  gmask_t  lane_double;
  logic    [GroupLanes-1:0][6:0] lane_syndrome;

  // We read the row every cycle, whether or not the finish stage frees, to
  // keep the write-queue ready off the read enable of 32 macros. The finish
  // stage takes the RAM output in its first cycle and a held copy after that.
  assign lane_read = done_any && done_action == ReadWriteback;
  assign finish_code = read_fresh ? lane_code : hold_code;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_fresh <= 1'b0;
    end else begin
      read_fresh <= read_advance && done_action == ReadWriteback;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fresh) hold_code <= lane_code;
  end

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

    gsc_secded_dec u_dec (
        .code_i    (finish_code[lane]),
        .data_o    (lane_data[lane]),
        .single_o  (lane_single[lane]),
        .double_o  (lane_double[lane]),
        .syndrome_o(lane_syndrome[lane])
    );
  end

  // Only the finishing members' lanes count, because the other lanes were not
  // written for this load.
  gmask_t read_single;
  gmask_t read_double;
  logic   finish_single;
  logic   finish_double;
  smask_t drop_members;

  assign read_single = lane_single & finish_lanes;
  assign read_double = lane_double & finish_lanes;
  assign finish_double = finish_state == FinishWriteback && read_double != '0;
  assign finish_single = finish_state == FinishWriteback && read_single != '0 && !finish_double;

  // An uncorrectable lane drops only its own member's result when the load is
  // split-check, and the whole group's result otherwise.
  always_comb begin
    drop_members = '0;
    if (finish_double) begin
      drop_members = slot_lsplit[finish_slot] ? lane_members(read_double) : finish_members;
    end
  end

  // Finish sequencing
  //
  // A finishing load does not wait for its SECDED check. An uncorrectable
  // result is written back marked as dropped, and its record and kill request
  // follow a cycle later. The memory pass is delayed by that cycle so that it
  // can be withdrawn.
  logic     pass_now;
  logic     load_pass_now;
  smask_t   load_pass_members;
  slot_t    load_pass_slot;
  smask_t   load_pass_drop;
  err_evt_t record_q;
  logic     finish_killed;
  logic     finish_release;
  logic     wb_taken;

  // Finish stage control
  assign finish_killed = killed_i[finish_cta];
  assign wb_taken = wb_valid_o && wb_ready_i;
  assign wb_done = finish_state == FinishWriteback && (finish_killed || wb_taken);
  assign pass_now = read_release && done_pass;

  always_comb begin
    finish_free = 1'b0;
    finish_release = 1'b0;
    load_pass_now = 1'b0;
    unique case (finish_state)
      FinishWriteback: begin
        finish_free = wb_done;
        load_pass_now = wb_taken && slot_precise[finish_slot];
        finish_release = wb_done && finish_last;
      end
      FinishFault: begin
        finish_free = fault_ready_i || finish_killed;
        finish_release = finish_free;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_state <= FinishIdle;
      finish_mask <= '0;
      finish_slot <= '0;
      finish_members <= '0;
      finish_lanes <= '0;
      finish_last <= 1'b0;
      finish_cta <= '0;
      mem_pass_o <= '0;
      load_pass_members <= '0;
      load_pass_slot <= '0;
      load_pass_drop <= '0;
    end else begin
      if (read_advance) begin
        finish_state <= done_action == ReadFault ? FinishFault : FinishWriteback;
        finish_mask <= read_mask;
        finish_slot <= done_slot;
        finish_members <= done_members;
        finish_lanes <= done_lanes;
        finish_last <= done_last;
        finish_cta <= done_cta;
      end else if (finish_free) begin
        finish_state <= FinishIdle;
        finish_mask <= '0;
      end

      // Memory pass
      mem_pass_o <= '0;
      for (int slice = 0; slice < MaxSlices; slice++) begin
        if (load_pass_members[slice] && !load_pass_drop[slice]) begin
          mem_pass_o[warp_id(slice_t'(slice), load_pass_slot)] <= 1'b1;
        end
      end
      if (pass_now) begin
        for (int slice = 0; slice < MaxSlices; slice++) begin
          if (done_group[slice]) mem_pass_o[warp_id(slice_t'(slice), done_warp)] <= 1'b1;
        end
      end

      load_pass_members <= load_pass_now ? finish_members : '0;
      load_pass_slot <= slot_warp[finish_slot];
      load_pass_drop <= drop_members;
    end
  end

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
      slot_pending  <= '0;
      slot_lsplit   <= '0;
      slot_owed     <= '0;
      slot_lost     <= '0;
      slot_finished <= '0;
      slot_failed   <= '0;
    end else begin
      slot_pending <= pending_next;
      for (int index = 0; index < InstrSlots; index++) begin
        if (issue_i && issue_last_i && issue_islot_i == islot_t'(index)) slot_issued[index] <= 1'b1;
      end
      if (lookup_decide) slot_owed[lookup_i.islot] <= 1'b0;
      if (delivery_i.valid && delivery_i.lost) slot_lost[delivery_i.islot] <= 1'b1;
      if (delivery_error) begin
        slot_error[delivery_i.islot]  <= 1'b1;
        slot_failed[delivery_i.islot] <= slot_failed[delivery_i.islot] | delivery_members;
      end
      if (store_done_i.valid && axi_error(store_done_i.resp)) begin
        slot_error[store_done_i.islot] <= 1'b1;
      end
      if (wb_done) slot_finished[finish_slot] <= slot_finished[finish_slot] | finish_members;
      if (read_release) slot_valid[done_slot] <= 1'b0;
      if (finish_release) slot_valid[finish_slot] <= 1'b0;
      // New slot
      if (alloc_i) begin
        slot_valid[alloc_islot_o]    <= 1'b1;
        slot_issued[alloc_islot_o]   <= instr_i.mask == '0;
        slot_error[alloc_islot_o]    <= 1'b0;
        slot_lsplit[alloc_islot_o]   <= instr_i.lsplit;
        slot_owed[alloc_islot_o]     <= instr_i.lsplit && instr_i.mask != '0;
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

  // Error record and kill request
  //
  // We register the check result before the lane pick, so the RAM read, the
  // decoders and the pick span two cycles. The slot may be freed before the
  // record leaves, but it is not written again until that cycle ends.
  logic                          check_valid;
  islot_t                        check_slot;
  gmask_t                        check_single;
  gmask_t                        check_double;
  logic   [GroupLanes-1:0][ 6:0] check_syndrome;
  logic                          check_uncorrected;
  lane_t                         error_lane;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      check_valid <= 1'b0;
    end else begin
      check_valid <= wb_taken && (finish_double || finish_single);
    end
  end

  always_ff @(posedge clk) begin
    if (finish_state == FinishWriteback) begin
      check_slot     <= finish_slot;
      check_single   <= read_single;
      check_double   <= read_double;
      check_syndrome <= lane_syndrome;
    end
  end

  assign check_uncorrected = check_double != '0;
  assign error_lane = first_lane(check_uncorrected ? check_double : check_single);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q   <= '0;
      kill_req_o <= '0;
    end else begin
      kill_req_o <= '0;
      if (check_valid) begin
        record_q.valid <= 1'b1;
        record_q.irq <= check_uncorrected;
        record_q.rec <= '0;
        record_q.rec.cls <= check_uncorrected ? ErrRetUncorrected : ErrRetCorrected;
        record_q.rec.warp <= warp_id(group_base(slot_group[check_slot]), slot_warp[check_slot]);
        record_q.rec.cta <= slot_cta[check_slot];
        record_q.rec.lane <= group_lane(slot_group[check_slot], error_lane);
        record_q.rec.syndrome <= check_syndrome[error_lane];
        record_q.rec.pc <= slot_pc[check_slot];
        record_q.rec.addr <= addr_t'(check_slot);
        if (check_uncorrected) kill_req_o[slot_cta[check_slot]] <= 1'b1;
      end else if (err_ready_i) begin
        record_q.valid <= 1'b0;
      end
    end
  end

  assign err_o = record_q;

  // Issuing group and PC of a store whose write data failed its check
  assign info_warp_o = warp_id(group_base(slot_group[info_islot_i]), slot_warp[info_islot_i]);
  assign info_pc_o = slot_pc[info_islot_i];

  // Issuing group and PC of a load whose L1 lookup found a parity error
  assign l1_warp_o = warp_id(group_base(slot_group[l1_islot_i]), slot_warp[l1_islot_i]);
  assign l1_pc_o = slot_pc[l1_islot_i];
  assign l1_group_o = slot_group[l1_islot_i];

  // Outputs
  //
  // A load waits while the check or record of the one before is still in
  // flight, so a finishing load always has room for its own record.
  assign wb_valid_o = finish_state == FinishWriteback && !finish_killed && !check_valid &&
      !record_q.valid;
  assign wb_drop_o = (finish_members & ~drop_members) == '0;
  assign wb_o = '{
          slot: slot_warp[finish_slot],
          group: finish_members & ~drop_members,
          cta: finish_cta,
          rd: slot_rd[finish_slot],
          mask: finish_lanes,
          data: lane_data
      };

  assign fault_valid_o = finish_state == FinishFault && !finish_killed;

  // A split-check load in precise mode halts only its failed members, and its
  // record names the narrow warp of the faulting lane.
  lane_t fault_lane;
  logic  fault_member;

  assign fault_lane   = slot_error_lane[finish_slot];
  assign fault_member = slot_lsplit[finish_slot] && slot_precise[finish_slot];

  // Fault record
  always_comb begin
    fault_o = '0;
    fault_o.valid = fault_valid_o;
    fault_o.slot = slot_warp[finish_slot];
    fault_o.group = finish_members;
    fault_o.cta = finish_cta;
    fault_o.rec.cls = slot_store[finish_slot] ? ErrAxiWrite : ErrAxiRead;
    if (fault_member) begin
      fault_o.rec.warp = warp_id(slice_t'(fault_lane[4:3]), slot_warp[finish_slot]);
      fault_o.rec.lane = lane_t'(fault_lane[2:0]);
    end else begin
      fault_o.rec.warp = warp_id(group_base(slot_group[finish_slot]), slot_warp[finish_slot]);
      fault_o.rec.lane = group_lane(slot_group[finish_slot], fault_lane);
    end
    fault_o.rec.cta = finish_cta;
    fault_o.rec.resp = slot_error_resp[finish_slot];
    fault_o.rec.pc = slot_pc[finish_slot];
    fault_o.rec.addr = slot_error_addr[finish_slot];
  end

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
      read_mask == (done_any ? smask_slots_t'(1) << done_slot : '0))
  else $error("gsc_lsu_return: read mask differs from the read stage slot");
  assert property (@(posedge clk) disable iff (!rst_ni)
      finish_mask == (finish_state != FinishIdle ? smask_slots_t'(1) << finish_slot : '0))
  else $error("gsc_lsu_return: finish mask differs from the finish stage slot");
  assert property (@(posedge clk) disable iff (!rst_ni)
      read_fresh |-> finish_state == FinishWriteback)
  else $error("gsc_lsu_return: row read for a finish stage that writes nothing back");
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_any && finish_state != FinishIdle |-> done_slot != finish_slot)
  else $error("gsc_lsu_return: one slot in the read and finish stages");
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_any |-> slot_valid[done_slot] && (whole_slots[done_slot] ||
      (slot_lsplit[done_slot] && !slot_owed[done_slot])))
  else $error("gsc_lsu_return: picked slot is not done");
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_any && done_action != ReadRelease |-> whole_slots[done_slot] ||
      ready_members[done_slot] != '0)
  else $error("gsc_lsu_return: picked slot has nothing to finish");
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_any && done_action == ReadRelease |-> whole_slots[done_slot])
  else $error("gsc_lsu_return: slot released before its last piece");
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_any && done_action == ReadWriteback && slot_lsplit[done_slot] |-> done_members != '0 &&
      (done_members & ~ready_members[done_slot]) == '0)
  else $error("gsc_lsu_return: read stage holds a member that is not ready");
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_any |-> done_cta == slot_cta[done_slot] && done_warp == slot_warp[done_slot])
  else $error("gsc_lsu_return: read stage copy of the slot is stale");
  assert property (@(posedge clk) disable iff (!rst_ni)
      lookup_i.valid |-> slot_valid[lookup_i.islot] && !slot_store[lookup_i.islot])
  else $error("gsc_lsu_return: lookup for a slot that holds no load");
  assert property (@(posedge clk) disable iff (!rst_ni)
      lookup_decide |-> !slot_lsplit[lookup_i.islot] || slot_owed[lookup_i.islot])
  else $error("gsc_lsu_return: second decision for one load");
  assert property (@(posedge clk) disable iff (!rst_ni)
      alloc_i |-> slot_pending[alloc_islot_o] == '0 && member_pending[alloc_islot_o] == '0)
  else $error("gsc_lsu_return: slot allocated with pieces outstanding");
  // Member count check
  logic member_underflow;

  always_comb begin
    member_underflow = 1'b0;
    for (int slice = 0; slice < MaxSlices; slice++) begin
      if (delivery_i.valid && delivery_members[slice] &&
          member_pending[delivery_i.islot][slice] == '0 &&
          !(lookup_i.valid && lookup_i.islot == delivery_i.islot && lookup_members[slice])) begin
        member_underflow = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) !member_underflow)
  else $error("gsc_lsu_return: delivery for a member with no piece looked up");
  assert property (@(posedge clk) disable iff (!rst_ni)
      finish_state != FinishIdle |-> finish_members != '0)
  else $error("gsc_lsu_return: finish with no member");
  assert property (@(posedge clk) disable iff (!rst_ni) fault_valid_o |->
      !(load_failed && load_failure.islot == finish_slot) &&
      !(store_failed && store_failure.islot == finish_slot))
  else $error("gsc_lsu_return: fault raised before its record was written");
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
  assert property (@(posedge clk) disable iff (!rst_ni)
      wb_valid_o && !wb_ready_i |=> finish_state == FinishWriteback)
  else $error("gsc_lsu_return: writeback withdrawn");
  assert property (@(posedge clk) disable iff (!rst_ni)
      err_o.valid && !err_ready_i |=> err_o.valid && $stable(
      err_o
  ))
  else $error("gsc_lsu_return: error record withdrawn");
`endif

endmodule
