// Barrier counters of the CTA unit, one per CTA slot. Arrivals add the
// threads of the arriving group, and exits and halts lower the live count. We
// release one barrier per cycle when arrivals reach the live count, and keep
// the lowest waiting thread of each CTA for the record of a stuck barrier.
module gsc_cta_barrier
  import gsc_pkg::*;
  import gsc_cta_pkg::first8;
(
    input  logic                             clk,
    input  logic                             rst_ni,
    input  logic                             start_i,
    input  cta_t                             start_cta_i,
    input  tcount_t                          start_threads_i,
    input  logic        [  MaxCtas-1:0]      active_i,
    input  logic        [  MaxCtas-1:0]      dead_i,
    input  cta_t        [ MaxWarps-1:0]      warp_cta_i,
    input  logic                             init_valid_i,
    input  warp_t                            init_warp_i,
    input  logic        [          6:0]      init_index_i,
    input  bar_arrive_t                      bar_arrive_i,
    input  exit_evt_t   [MaxSlices-1:0]      exit_i,
    output kill_t                            bar_release_o,
    output logic        [  MaxCtas-1:0]      complete_o,
    output logic        [  MaxCtas-1:0]      waiter_valid_o,
    output warp_t       [  MaxCtas-1:0]      waiter_warp_o,
    output logic        [  MaxCtas-1:0][2:0] waiter_lane_o,
    output pc_t         [  MaxCtas-1:0]      waiter_pc_o
);

  tcount_t [MaxCtas-1:0] arrivals;
  tcount_t [MaxCtas-1:0] live;
  logic [MaxWarps-1:0][3:0] warp_arrived;

  // We drop arrivals of a halted warp, because one can still come out of the
  // LSU after another split of the warp has halted.
  logic [MaxSlices-1:0][3:0] arrive_count;
  logic [5:0] arrive_total;
  logic [MaxWarps-1:0] halted_q;

  always_comb begin
    arrive_total = '0;
    for (int s = 0; s < MaxSlices; s++) begin
      arrive_count[s] = (bar_arrive_i.valid && bar_arrive_i.group[s] &&
                         !halted_q[warp_id(2'(s), bar_arrive_i.slot)]) ?
          4'($countones(bar_arrive_i.mask[Lanes*s+:Lanes])) : 4'd0;
      arrive_total = arrive_total + 6'(arrive_count[s]);
    end
  end

  // Exits and halts, per slice
  logic [MaxSlices-1:0][3:0] exit_count;
  logic [MaxSlices-1:0][3:0] halt_take;

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      automatic warp_t warp = exit_i[s].warp;
      automatic
      logic
      same_cycle = bar_arrive_i.valid && bar_arrive_i.group[warp[6:5]] &&
          bar_arrive_i.slot == warp[4:0];
      exit_count[s] = exit_i[s].valid ? 4'($countones(exit_i[s].mask)) : 4'd0;
      halt_take[s]  = '0;
      if (exit_i[s].valid && exit_i[s].halt) begin
        halt_take[s] = warp_arrived[warp] + (same_cycle ? arrive_count[warp[6:5]] : 4'd0);
      end
    end
  end

  // We ignore late exits, halts and arrivals of a killed CTA, because its
  // threads no longer count.
  tcount_t [MaxCtas-1:0] add;
  tcount_t [MaxCtas-1:0] take;
  tcount_t [MaxCtas-1:0] gone;

  always_comb begin
    for (int c = 0; c < MaxCtas; c++) begin
      add[c]  = '0;
      take[c] = '0;
      gone[c] = '0;
      if (!dead_i[c]) begin
        if (bar_arrive_i.valid && bar_arrive_i.cta == cta_t'(c)) add[c] = tcount_t'(arrive_total);
        for (int s = 0; s < MaxSlices; s++) begin
          if (exit_i[s].valid && exit_i[s].cta == cta_t'(c)) begin
            take[c] = take[c] + tcount_t'(halt_take[s]);
            gone[c] = gone[c] + tcount_t'(exit_count[s]);
          end
        end
      end
    end
  end

  // Release choice
  logic [MaxCtas-1:0] complete;
  logic [MaxCtas-1:0] ready;
  cta_t release_cta;

  always_comb begin
    for (int c = 0; c < MaxCtas; c++) begin
      complete[c] = (arrivals[c] == live[c]) && (arrivals[c] != '0);
    end
    ready = complete & active_i;
    release_cta = '0;
    for (int c = MaxCtas - 1; c >= 0; c--) if (ready[c]) release_cta = cta_t'(c);
  end

  assign complete_o = complete;

  // Lowest waiting thread per CTA
  logic [MaxWarps-1:0][6:0] warp_index;
  logic [MaxCtas-1:0] waiter_valid;
  logic [MaxCtas-1:0][6:0] waiter_index;
  warp_t [MaxCtas-1:0] waiter_warp;
  logic [MaxCtas-1:0][2:0] waiter_lane;
  pc_t [MaxCtas-1:0] waiter_pc;

  logic [MaxSlices-1:0] halt_now;
  logic arrive_any;
  logic [6:0] arrive_index;
  warp_t arrive_warp;
  logic [2:0] arrive_lane;

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) halt_now[s] = exit_i[s].valid && exit_i[s].halt;

    arrive_any   = 1'b0;
    arrive_index = '0;
    arrive_warp  = '0;
    arrive_lane  = '0;
    for (int s = MaxSlices - 1; s >= 0; s--) begin
      automatic warp_t warp = warp_id(2'(s), bar_arrive_i.slot);
      automatic logic [2:0] lane = first8(bar_arrive_i.mask[Lanes*s+:Lanes]);
      automatic logic halting = 1'b0;
      for (int h = 0; h < MaxSlices; h++) begin
        if (halt_now[h] && exit_i[h].warp == warp) halting = 1'b1;
      end
      if (arrive_count[s] != '0 && !halting && (!arrive_any || warp_index[warp] <= arrive_index))
      begin
        arrive_any   = 1'b1;
        arrive_index = warp_index[warp];
        arrive_warp  = warp;
        arrive_lane  = lane;
      end
    end
  end

  assign waiter_valid_o = waiter_valid;
  assign waiter_warp_o  = waiter_warp;
  assign waiter_lane_o  = waiter_lane;
  assign waiter_pc_o    = waiter_pc;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      arrivals <= '0;
      live <= '0;
      warp_arrived <= '0;
      bar_release_o <= '0;
    end else begin
      bar_release_o.valid <= ready != '0;
      bar_release_o.cta   <= release_cta;

      for (int c = 0; c < MaxCtas; c++) begin
        live[c] <= live[c] - gone[c];
        arrivals[c] <= arrivals[c] + add[c] - take[c];
        if (ready != '0 && release_cta == cta_t'(c)) arrivals[c] <= '0;
        if (start_i && start_cta_i == cta_t'(c)) begin
          live[c] <= start_threads_i;
          arrivals[c] <= '0;
        end
      end

      for (int s = 0; s < MaxSlices; s++) begin
        if (arrive_count[s] != '0) begin
          warp_arrived[warp_id(2'(s), bar_arrive_i.slot)] <=
              warp_arrived[warp_id(2'(s), bar_arrive_i.slot)] + arrive_count[s];
        end
      end
      for (int s = 0; s < MaxSlices; s++) begin
        if (exit_i[s].valid && exit_i[s].halt) warp_arrived[exit_i[s].warp] <= '0;
      end
      for (int w = 0; w < MaxWarps; w++) begin
        if (ready != '0 && warp_cta_i[w] == release_cta) warp_arrived[w] <= '0;
      end
      if (init_valid_i) warp_arrived[init_warp_i] <= '0;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q <= '0;
    end else begin
      for (int s = 0; s < MaxSlices; s++) begin
        if (exit_i[s].valid && exit_i[s].halt) halted_q[exit_i[s].warp] <= 1'b1;
      end
      if (init_valid_i) halted_q[init_warp_i] <= 1'b0;
    end
  end

  // Warp index without reset
  always_ff @(posedge clk) begin
    if (init_valid_i) warp_index[init_warp_i] <= init_index_i;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      waiter_valid <= '0;
      waiter_index <= '0;
      waiter_warp  <= '0;
      waiter_lane  <= '0;
      waiter_pc    <= '0;
    end else begin
      for (int c = 0; c < MaxCtas; c++) begin
        automatic logic held = waiter_valid[c];
        for (int s = 0; s < MaxSlices; s++) begin
          if (halt_now[s] && exit_i[s].warp == waiter_warp[c]) held = 1'b0;
        end

        // A later split of the same warp counts when it brings a lower lane.
        if (arrive_any && bar_arrive_i.cta == cta_t'(c) && (!held || arrive_index < waiter_index[c] ||
            (arrive_index == waiter_index[c] && arrive_lane < waiter_lane[c]))) begin
          held = 1'b1;
          waiter_index[c] <= arrive_index;
          waiter_warp[c]  <= arrive_warp;
          waiter_lane[c]  <= arrive_lane;
          waiter_pc[c]    <= bar_arrive_i.pc;
        end
        if ((ready != '0 && release_cta == cta_t'(c)) || (start_i && start_cta_i == cta_t'(c))) begin
          held = 1'b0;
        end
        waiter_valid[c] <= held;
      end
    end
  end

`ifndef SYNTHESIS
  // The lint counts the reset in disable iff as a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  for (genvar c = 0; c < MaxCtas; c++) begin : g_assert_cta
    assert property (@(posedge clk) disable iff (!rst_ni) active_i[c] |-> arrivals[c] <= live[c])
    else $error("gsc_cta_barrier: CTA %0d has more arrivals than live threads", c);
    assert property (@(posedge clk) disable iff (!rst_ni) gone[c] <= live[c])
    else $error("gsc_cta_barrier: live count of CTA %0d wraps", c);
  end
  assert property (@(posedge clk) disable iff (!rst_ni) bar_release_o.valid |=> !bar_release_o.valid
                   || bar_release_o.cta != $past(
      bar_release_o.cta
  ))
  else $error("gsc_cta_barrier: one barrier released twice in a row");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
