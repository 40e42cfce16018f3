// Load return finish stage: writeback, fault and error record
//
// The finish stage holds one load, or the failed members of one, until the
// register file or the fault path takes it. A finishing load does not wait
// for its SECDED check. An uncorrectable result is written back marked as
// dropped, and its record and kill request follow a cycle later.
module gsc_lsu_return_finish
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_ni,
    input  logic                            read_release_i,
    input  logic                            read_advance_i,
    input  logic      [InstrSlots-1:0]      read_mask_i,
    input  logic                            done_any_i,
    input  islot_t                          done_slot_i,
    input  logic                            done_writeback_i,
    input  logic                            done_fault_i,
    input  smask_t                          done_members_i,
    input  gmask_t                          done_lanes_i,
    input  logic                            done_last_i,
    input  logic                            done_pass_i,
    input  smask_t                          done_group_i,
    input  slot_t                           done_warp_i,
    input  cta_t                            done_cta_i,
    input  code_t     [GroupLanes-1:0]      lane_code_i,
    input  logic      [InstrSlots-1:0]      slot_store_i,
    input  logic      [InstrSlots-1:0]      slot_precise_i,
    input  logic      [InstrSlots-1:0]      slot_lsplit_i,
    input  cta_t      [InstrSlots-1:0]      slot_cta_i,
    input  slot_t     [InstrSlots-1:0]      slot_warp_i,
    input  smask_t    [InstrSlots-1:0]      slot_group_i,
    input  reg_t      [InstrSlots-1:0]      slot_rd_i,
    input  pc_t       [InstrSlots-1:0]      slot_pc_i,
    input  addr_t     [InstrSlots-1:0]      slot_error_addr_i,
    input  lane_t     [InstrSlots-1:0]      slot_error_lane_i,
    input  logic      [InstrSlots-1:0][1:0] slot_error_resp_i,
    input  logic      [   MaxCtas-1:0]      killed_i,
    output logic                            finish_accept_o,
    output logic      [InstrSlots-1:0]      finish_mask_o,
    output islot_t                          finish_slot_o,
    output smask_t                          finish_members_o,
    output logic                            finish_release_o,
    output logic                            wb_done_o,
    output logic                            wb_valid_o,
    input  logic                            wb_ready_i,
    output group_wb_t                       wb_o,
    output logic                            wb_drop_o,
    output warp_vec_t                       mem_pass_o,
    output logic                            fault_valid_o,
    input  logic                            fault_ready_i,
    output fault_t                          fault_o,
    output err_evt_t                        err_o,
    input  logic                            err_ready_i,
    output logic      [   MaxCtas-1:0]      kill_req_o
);

  typedef logic [InstrSlots-1:0] smask_slots_t;

  typedef enum logic [1:0] {
    FinishIdle,
    FinishWriteback,
    FinishFault
  } finish_e;

  smask_slots_t                       finish_mask;
  finish_e                            finish_state;
  islot_t                             finish_slot;
  smask_t                             finish_members;
  gmask_t                             finish_lanes;
  logic                               finish_last;
  cta_t                               finish_cta;
  logic                               finish_free;
  logic                               wb_done;

  // Row decode
  logic                               read_fresh;
  code_t        [GroupLanes-1:0]      hold_code;
  code_t        [GroupLanes-1:0]      finish_code;
  glanes_t                            lane_data;
  gmask_t                             lane_single;
  gmask_t                             lane_double;
  logic         [GroupLanes-1:0][6:0] lane_syndrome;

  // The lane buffers are read whenever the read stage holds a writeback, and
  // the finish stage takes their output in its first cycle and a held copy
  // after that.
  assign finish_code = read_fresh ? lane_code_i : hold_code;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_fresh <= 1'b0;
    end else begin
      read_fresh <= read_advance_i && done_writeback_i;
    end
  end

  always_ff @(posedge clk) begin
    if (read_fresh) hold_code <= lane_code_i;
  end

  for (genvar lane = 0; lane < GroupLanes; lane++) begin : g_lane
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

  assign read_single   = lane_single & finish_lanes;
  assign read_double   = lane_double & finish_lanes;
  assign finish_double = finish_state == FinishWriteback && read_double != '0;
  assign finish_single = finish_state == FinishWriteback && read_single != '0 && !finish_double;

  // An uncorrectable lane drops only its own member's result when the load is
  // split-check, and the whole group's result otherwise.
  always_comb begin
    drop_members = '0;
    if (finish_double) begin
      drop_members = slot_lsplit_i[finish_slot] ? lane_members(read_double) : finish_members;
    end
  end

  // Finish sequencing
  //
  // The memory pass is delayed by the cycle of the check so that it can be
  // withdrawn.
  logic     pass_now;
  logic     load_pass_now;
  smask_t   load_pass_members;
  slot_t    load_pass_slot;
  smask_t   load_pass_drop;
  err_evt_t record_q;
  logic     finish_killed;
  logic     finish_release;
  logic     wb_taken;
  logic     check_valid;

  // Finish stage control
  assign finish_killed = killed_i[finish_cta];
  assign wb_taken = wb_valid_o && wb_ready_i;
  assign wb_done = finish_state == FinishWriteback && (finish_killed || wb_taken);
  assign pass_now = read_release_i && done_pass_i;

  always_comb begin
    finish_free = 1'b0;
    finish_release = 1'b0;
    load_pass_now = 1'b0;
    unique case (finish_state)
      FinishWriteback: begin
        finish_free = wb_done;
        load_pass_now = wb_taken && slot_precise_i[finish_slot];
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
      if (read_advance_i) begin
        finish_state <= done_fault_i ? FinishFault : FinishWriteback;
        finish_mask <= read_mask_i;
        finish_slot <= done_slot_i;
        finish_members <= done_members_i;
        finish_lanes <= done_lanes_i;
        finish_last <= done_last_i;
        finish_cta <= done_cta_i;
      end else if (finish_free) begin
        finish_state <= FinishIdle;
        finish_mask  <= '0;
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
          if (done_group_i[slice]) mem_pass_o[warp_id(slice_t'(slice), done_warp_i)] <= 1'b1;
        end
      end

      load_pass_members <= load_pass_now ? finish_members : '0;
      load_pass_slot <= slot_warp_i[finish_slot];
      load_pass_drop <= drop_members;
    end
  end

  // Finish stage outputs
  assign finish_accept_o = finish_state == FinishIdle || finish_free;
  assign finish_mask_o = finish_mask;
  assign finish_slot_o = finish_slot;
  assign finish_members_o = finish_members;
  assign finish_release_o = finish_release;
  assign wb_done_o = wb_done;

  // Error record and kill request
  //
  // We register the check result before the lane pick, so the RAM read, the
  // decoders and the pick span two cycles. The slot may be freed before the
  // record leaves, but it is not written again until that cycle ends.
  islot_t                       check_slot;
  gmask_t                       check_single;
  gmask_t                       check_double;
  logic   [GroupLanes-1:0][6:0] check_syndrome;
  logic                         check_uncorrected;
  lane_t                        error_lane;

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
        record_q.rec.warp <= warp_id(group_base(slot_group_i[check_slot]), slot_warp_i[check_slot]);
        record_q.rec.cta <= slot_cta_i[check_slot];
        record_q.rec.lane <= group_lane(slot_group_i[check_slot], error_lane);
        record_q.rec.syndrome <= check_syndrome[error_lane];
        record_q.rec.pc <= slot_pc_i[check_slot];
        record_q.rec.addr <= addr_t'(check_slot);
        if (check_uncorrected) kill_req_o[slot_cta_i[check_slot]] <= 1'b1;
      end else if (err_ready_i) begin
        record_q.valid <= 1'b0;
      end
    end
  end

  assign err_o = record_q;

  // Writeback
  //
  // A load waits while the check or record of the one before is still in
  // flight, so a finishing load always has room for its own record.
  assign wb_valid_o = finish_state == FinishWriteback && !finish_killed && !check_valid &&
      !record_q.valid;
  assign wb_drop_o = (finish_members & ~drop_members) == '0;
  assign wb_o = '{
          slot: slot_warp_i[finish_slot],
          group: finish_members & ~drop_members,
          cta: finish_cta,
          rd: slot_rd_i[finish_slot],
          mask: finish_lanes,
          data: lane_data
      };

  // Fault
  assign fault_valid_o = finish_state == FinishFault && !finish_killed;

  // A split-check load in precise mode halts only its failed members, and its
  // record names the narrow warp of the faulting lane.
  lane_t fault_lane;
  logic  fault_member;

  assign fault_lane   = slot_error_lane_i[finish_slot];
  assign fault_member = slot_lsplit_i[finish_slot] && slot_precise_i[finish_slot];

  // Fault record
  always_comb begin
    fault_o = '0;
    fault_o.valid = fault_valid_o;
    fault_o.slot = slot_warp_i[finish_slot];
    fault_o.group = finish_members;
    fault_o.cta = finish_cta;
    fault_o.rec.cls = slot_store_i[finish_slot] ? ErrAxiWrite : ErrAxiRead;
    if (fault_member) begin
      fault_o.rec.warp = warp_id(slice_t'(fault_lane[4:3]), slot_warp_i[finish_slot]);
      fault_o.rec.lane = lane_t'(fault_lane[2:0]);
    end else begin
      fault_o.rec.warp = warp_id(group_base(slot_group_i[finish_slot]), slot_warp_i[finish_slot]);
      fault_o.rec.lane = group_lane(slot_group_i[finish_slot], fault_lane);
    end
    fault_o.rec.cta  = finish_cta;
    fault_o.rec.resp = slot_error_resp_i[finish_slot];
    fault_o.rec.pc   = slot_pc_i[finish_slot];
    fault_o.rec.addr = slot_error_addr_i[finish_slot];
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni)
      finish_mask == (finish_state != FinishIdle ? smask_slots_t'(1) << finish_slot : '0))
  else $error("gsc_lsu_return_finish: finish mask differs from the finish stage slot");
  assert property (@(posedge clk) disable iff (!rst_ni)
      read_fresh |-> finish_state == FinishWriteback)
  else $error("gsc_lsu_return_finish: row read for a finish stage that writes nothing back");
  assert property (@(posedge clk) disable iff (!rst_ni)
      done_any_i && finish_state != FinishIdle |-> done_slot_i != finish_slot)
  else $error("gsc_lsu_return_finish: one slot in the read and finish stages");
  assert property (@(posedge clk) disable iff (!rst_ni)
      finish_state != FinishIdle |-> finish_members != '0)
  else $error("gsc_lsu_return_finish: finish with no member");
  assert property (@(posedge clk) disable iff (!rst_ni)
      wb_valid_o && !wb_ready_i |=> finish_state == FinishWriteback)
  else $error("gsc_lsu_return_finish: writeback withdrawn");
  assert property (@(posedge clk) disable iff (!rst_ni)
      err_o.valid && !err_ready_i |=> err_o.valid && $stable(
      err_o
  ))
  else $error("gsc_lsu_return_finish: error record withdrawn");
`endif

endmodule
