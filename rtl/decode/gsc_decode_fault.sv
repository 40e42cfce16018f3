// Buffer head fault reports
module gsc_decode_fault (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset as their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input gsc_pkg::warp_vec_t                              request_i,
    // Record fields per warp
    input gsc_pkg::warp_vec_t                              fill_fault_i,
    input gsc_pkg::gang_e     [gsc_pkg::MaxWarps-1:0]      width_i,
    input gsc_pkg::cta_t      [gsc_pkg::MaxWarps-1:0]      cta_i,
    input logic               [gsc_pkg::MaxWarps-1:0][1:0] resp_i,
    input gsc_pkg::pc_t       [gsc_pkg::MaxWarps-1:0]      pc_i,
    input gsc_pkg::gmask_t    [gsc_pkg::MaxWarps-1:0]      mask_i,
    input gsc_pkg::warp_vec_t                              halted_i,

    output gsc_pkg::warp_t  warp_o,
    output gsc_pkg::smask_t group_o,
    output gsc_pkg::fault_t fault_o
);

  import gsc_pkg::*;

  typedef logic [$clog2(MaxGangLanes)-1:0] gang_lane_t;

  warp_vec_t grant;

  gsc_rr_arb #(
      .N(MaxWarps)
  ) u_arb (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .req_i    (request_i),
      .advance_i(1'b1),
      .gnt_o    (grant),
      /* verilator lint_off PINCONNECTEMPTY */
      .valid_o  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_comb begin
    warp_o = '0;
    for (int w = 0; w < MaxWarps; w++) begin
      if (grant[w]) warp_o = warp_t'(w);
    end
    unique case (width_i[warp_o])
      GangFour: group_o = 4'hf;
      GangTwo:  group_o = (smask_t'(2'b11) << warp_o[6:5]);
      default:  group_o = smask_t'(1 << warp_o[6:5]);
    endcase
  end

  // Lowest active lane per warp
  //
  // We find it for every warp from the registered fetch mask and halt flags,
  // and the one-hot grant picks it by AND-OR, which keeps the lane off the
  // encoded warp number. A halted member's lanes can still sit in its gang's
  // pair and are left out.
  gmask_t     [MaxWarps-1:0] active;
  gang_lane_t [MaxWarps-1:0] first_lane;
  gang_lane_t                grant_lane;

  always_comb begin
    for (int w = 0; w < MaxWarps; w++) begin
      active[w] = '0;
      for (int m = 0; m < MaxSlices; m++) begin
        automatic int member = w / MaxSlots + m;
        automatic warp_t member_warp = warp_id(slice_t'(member), slot_t'(w % MaxSlots));
        if (member < MaxSlices && !halted_i[member_warp]) begin
          active[w][m*Lanes+:Lanes] = mask_i[w][m*Lanes+:Lanes];
        end
      end
      first_lane[w] = '0;
      for (int l = MaxGangLanes - 1; l >= 0; l--) begin
        if (active[w][l]) first_lane[w] = gang_lane_t'(l);
      end
    end

    grant_lane = '0;
    for (int w = 0; w < MaxWarps; w++) begin
      if (grant[w]) grant_lane = grant_lane | first_lane[w];
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_o <= '0;
    end else begin
      fault_o <= '0;
      if (request_i != '0) begin
        fault_o.valid <= 1'b1;
        fault_o.slot <= warp_o[4:0];
        fault_o.group <= group_o;
        fault_o.cta <= cta_i[warp_o];
        fault_o.rec.cls <= fill_fault_i[warp_o] ? ErrAxiFill : ErrInvalidOp;
        fault_o.rec.warp <= warp_o;
        fault_o.rec.cta <= cta_i[warp_o];
        fault_o.rec.lane <= grant_lane;
        fault_o.rec.resp <= fill_fault_i[warp_o] ? resp_i[warp_o] : 2'b00;
        fault_o.rec.pc <= pc_i[warp_o];
        fault_o.rec.addr <= pc_i[warp_o];
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) fault_o.valid |-> fault_o.group != '0)
  else $error("gsc_decode_fault: fault without a group");
  assert property (@(posedge clk) disable iff (!rst_ni) request_i != '0 |-> active[warp_o] != '0)
  else $error("gsc_decode_fault: faulting group without an active lane");
`endif

endmodule
