// ECC events of the collector reads. Each returning read gives at most one
// record, picked in the order consumed double-bit lane, corrected lane,
// unconsumed double-bit lane. A consumed double-bit lane also requests the
// kill of its CTA.
module gsc_coll_err
  import gsc_pkg::*;
  import gsc_rf_pkg::*;
#(
    parameter int unsigned Slice = 0
) (
    input  logic                                          clk,
    input  logic                                          rst_ni,
    input  logic           [NumBanks-1:0]                 read_valid_i,
    input  row_t           [NumBanks-1:0]                 read_row_i,
    input  lmask_t         [NumBanks-1:0]                 single_i,
    input  lmask_t         [NumBanks-1:0]                 double_i,
    input  logic           [NumBanks-1:0][Lanes-1:0][6:0] syndrome_i,
    input  lmask_t         [NumBanks-1:0]                 consumed_i,
    input  slot_t          [NumBanks-1:0]                 slot_i,
    input  cta_t           [NumBanks-1:0]                 cta_i,
    input  pc_t            [NumBanks-1:0]                 pc_i,
    input  smask_t         [NumBanks-1:0]                 group_i,
    output logic           [NumBanks-1:0]                 fatal_o,
    output collector_err_t                                err_o,
    output logic           [ MaxCtas-1:0]                 kill_req_o,
    output logic                                          busy_o
);

  logic [NumBanks-1:0] event_valid;
  err_evt_t [NumBanks-1:0] event_data;
  logic [MaxCtas-1:0] kill_req_d;

  // Record of each read
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_event
    lmask_t fatal_lanes;
    lmask_t pick_lanes;
    logic [2:0] pick;
    logic [1:0] member;
    slice_t leader;

    assign fatal_lanes   = double_i[bank] & consumed_i[bank];
    assign fatal_o[bank] = read_valid_i[bank] & (|fatal_lanes);

    always_comb begin
      event_data[bank]  = '0;
      event_valid[bank] = read_valid_i[bank] & (|single_i[bank] | (|double_i[bank]));
      if (|fatal_lanes) begin
        event_data[bank].irq = 1'b1;
        event_data[bank].rec.cls = ErrRfUncorrected;
        pick_lanes = fatal_lanes;
      end else if (|single_i[bank]) begin
        event_data[bank].rec.cls = ErrRfCorrected;
        pick_lanes = single_i[bank];
      end else begin
        event_data[bank].rec.cls = ErrRfUnconsumed;
        pick_lanes = double_i[bank];
      end

      // Lowest lane of the class
      pick = '0;
      for (int lane = Lanes - 1; lane >= 0; lane--) begin
        if (pick_lanes[lane]) pick = 3'(lane);
      end

      // Lane numbers count within the issuing group, so a gang's record names
      // its leader, the member in the lowest slice.
      member = 2'($countones(group_i[bank] & smask_t'((1 << Slice) - 1)));
      leader = slice_t'(Slice);
      for (int slice = MaxSlices - 1; slice >= 0; slice--) begin
        if (group_i[bank][slice]) leader = slice_t'(slice);
      end

      event_data[bank].valid = event_valid[bank];
      event_data[bank].rec.warp = warp_id(leader, slot_i[bank]);
      event_data[bank].rec.cta = cta_i[bank];
      event_data[bank].rec.lane = {member, pick};
      event_data[bank].rec.syndrome = syndrome_i[bank][pick];
      event_data[bank].rec.pc = pc_i[bank];
      event_data[bank].rec.addr = addr_t'({bank_t'(bank), read_row_i[bank]});
    end
  end

  // Kill requests
  always_comb begin
    kill_req_d = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (fatal_o[bank]) kill_req_d[cta_i[bank]] = 1'b1;
    end
  end

  // The second register only delays, which keeps a kill's record one cycle
  // behind its request at the CTA unit.
  collector_err_t record_q;
  collector_err_t err_q;
  logic [MaxCtas-1:0] kill_req_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      err_q <= '0;
      kill_req_q <= '0;
    end else begin
      record_q <= event_data;
      err_q <= record_q;
      kill_req_q <= kill_req_d;
    end
  end

  assign err_o = err_q;
  assign kill_req_o = kill_req_q;

  always_comb begin
    busy_o = 1'b0;
    for (int bank = 0; bank < NumBanks; bank++) busy_o |= record_q[bank].valid;
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Assertions sample the reset synchronously on purpose
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_record_check
    assert property (@(posedge clk) disable iff (!rst_ni) record_q[bank].valid && record_q[bank].irq
                     |-> kill_req_q[record_q[bank].rec.cta])
    else $error("gsc_coll_err: slice %0d bank %0d kill record without its request", Slice, bank);
  end
  for (genvar cta = 0; cta < MaxCtas; cta++) begin : g_kill_check
    logic recorded;
    always_comb begin
      recorded = 1'b0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (record_q[bank].valid && record_q[bank].irq && record_q[bank].rec.cta == cta_t'(cta)) begin
          recorded = 1'b1;
        end
      end
    end
    assert property (@(posedge clk) disable iff (!rst_ni) kill_req_q[cta] |-> recorded)
    else $error("gsc_coll_err: slice %0d kill request for CTA %0d without its record", Slice, cta);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
