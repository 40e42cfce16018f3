// RAS holds the APB3 registers, the interrupt, the performance counters and
// the local-reset sequence. Read data and pslverr are captured in the setup
// phase, so an access completes without wait states. A local reset quiesces
// the core, waits for idle, lets the CTA unit report every CTA as aborted and
// then holds the core in reset for 16 cycles.
module gsc_ras
  import gsc_pkg::*;
#(
    parameter gsc_cfg_t Cfg = GscFullCfg,
    parameter type apb_req_t = gsc_pkg::apb_req_t,
    parameter type apb_rsp_t = gsc_pkg::apb_rsp_t,
    parameter int unsigned NumErrSources =
        8 + FetchErrSources + 2 * MaxSlices + NumBanks * MaxSlices + AxiChannels
) (
    input  logic                          clk,
    input  logic                          rst_ni,
    input  apb_req_t                      apb_req_i,
    output apb_rsp_t                      apb_rsp_o,
    output logic                          irq_o,
    output policy_t                       policy_o,
    output logic                          quiesce_o,
    input  logic                          core_idle_i,
    output logic                          abort_o,
    input  logic                          abort_done_i,
    output logic                          core_rst_no,
    input  err_evt_t  [NumErrSources-1:0] err_i,
    input  perf_evt_t [    MaxSlices-1:0] perf_i,
    input  logic                          perf_lsplit_i,
    output logic      [             15:0] watchdog_limit_o,
    input  logic      [              4:0] resident_i
);

  localparam int unsigned NumSlices = Cfg.num_slices;
  localparam int unsigned NumPerf = 8;
  localparam logic [4:0] CoreResetCycles = 5'd16;
  localparam logic [4:0] ReleaseCycles = 5'd4;
  localparam logic [15:0] WatchdogReset = 16'(Cfg.watchdog_reset);

  typedef enum logic [2:0] {
    LocalIdle,
    LocalQuiesce,
    LocalAbort,
    LocalHold,
    LocalRelease
  } local_state_e;

  // Error log
  logic [7:0][31:0] error_count;
  logic [3:0][31:0] record_head;
  logic [4:0] record_count;
  logic [15:0] record_overflow;
  logic [5:0] irq_set;
  logic record_pop;

  gsc_ras_log #(
      .NumErrSources(NumErrSources)
  ) u_log (
      .clk,
      .rst_ni,
      .err_i     (err_i),
      .pop_i     (record_pop),
      .counter_o (error_count),
      .head_o    (record_head),
      .count_o   (record_count),
      .overflow_o(record_overflow),
      .irq_set_o (irq_set)
  );

  // Performance counters
  localparam logic [NumPerf-1:0][11:0] PerfAddr = {
    RegPerfMemstalls,
    RegPerfHolds,
    RegPerfLsplits,
    RegPerfStalls,
    RegPerfGang,
    RegPerfLanes,
    RegPerfIssues,
    RegPerfCycles
  };

  perf_evt_t [MaxSlices-1:0] perf_q;
  logic perf_lsplit_q;
  logic [NumPerf-1:0][5:0] perf_step;
  logic [NumPerf-1:0][5:0] perf_step_q;
  logic [NumPerf-1:0][31:0] perf_low;
  logic [NumPerf-1:0][31:0] perf_upper;
  logic [NumPerf-1:0] perf_carry;
  logic [NumPerf-1:0][31:0] perf_high;
  logic perf_clear;

  // Event inputs
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '0;
      perf_lsplit_q <= 1'b0;
    end else begin
      perf_q <= perf_i;
      perf_lsplit_q <= perf_lsplit_i;
    end
  end

  // Counter steps
  always_comb begin
    perf_step = '0;
    perf_step[0] = 6'd1;
    perf_step[5] = 6'(perf_lsplit_q);
    for (int s = 0; s < NumSlices; s++) begin
      perf_step[1] = perf_step[1] + 6'(perf_q[s].issue);
      perf_step[2] = perf_step[2] + 6'(perf_q[s].lanes);
      perf_step[3] = perf_step[3] + 6'(perf_q[s].gang);
      perf_step[4] = perf_step[4] + 6'(perf_q[s].stall);
      perf_step[6] = perf_step[6] + 6'(perf_q[s].hold);
      perf_step[7] = perf_step[7] + 6'(perf_q[s].memstall);
    end
  end

  // The low word carries into the high word a cycle late, to keep a 64-bit add
  // out of the counter loop. A low-word read adds the pending carry when it
  // latches the high word.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_step_q <= '0;
      perf_low <= '0;
      perf_upper <= '0;
      perf_carry <= '0;
    end else begin
      perf_step_q <= perf_step;
      for (int k = 0; k < NumPerf; k++) begin
        if (perf_clear) begin
          perf_low[k] <= '0;
          perf_upper[k] <= '0;
          perf_carry[k] <= 1'b0;
        end else begin
          {perf_carry[k], perf_low[k]} <= 33'(perf_low[k]) + 33'(perf_step_q[k]);
          perf_upper[k] <= perf_upper[k] + 32'(perf_carry[k]);
        end
      end
    end
  end

  // APB decode
  logic setup;
  logic access;
  logic capture;
  logic [11:0] addr;
  logic [31:0] read_data;
  logic mapped;
  logic writable;
  logic [NumPerf-1:0] perf_low_read;

  policy_t policy;
  logic ctrl_quiesce;
  logic [5:0] irq_status;
  logic [5:0] irq_enable;
  logic [15:0] watchdog;
  local_state_e local_state;
  logic [4:0] local_count;
  logic quiesced;
  logic core_idle_q;

  assign setup = apb_req_i.psel && !apb_req_i.penable;
  assign access = apb_req_i.psel && apb_req_i.penable;

  // We catch up a setup phase that fell in reset in the access phase, at the
  // cost of one wait state.
  assign capture = setup || (access && !apb_rsp_o.pready);
  assign addr = apb_req_i.paddr;
  assign quiesced = quiesce_o && core_idle_i && core_idle_q;

  // Read mux
  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    writable = 1'b0;
    perf_low_read = '0;
    unique case (addr)
      RegId: read_data = GscIdValue;
      RegConfig: read_data = {16'(Cfg.warps_per_slice), 16'(Cfg.num_slices)};
      RegCtrl: begin
        read_data[CtrlMergeEnable] = policy.merge_en;
        read_data[CtrlLoadSplitEnable] = policy.loadsplit_en;
        read_data[CtrlPrecise] = policy.precise;
        read_data[CtrlQuiesce] = ctrl_quiesce;
        read_data[CtrlLocalReset] = local_state != LocalIdle;
        writable = 1'b1;
      end
      RegStatus:
      read_data = {11'b0, resident_i, 13'b0, core_idle_i, local_state != LocalIdle, quiesced};
      RegIrqStatus: begin
        read_data = 32'(irq_status);
        writable  = 1'b1;
      end
      RegIrqEnable: begin
        read_data = 32'(irq_enable);
        writable  = 1'b1;
      end
      RegWatchdog: begin
        read_data = 32'(watchdog);
        writable  = 1'b1;
      end
      RegRecStatus: read_data = {record_overflow, 11'b0, record_count};
      RegRecWord: read_data = record_head[0];
      RegRecWord + 12'h4: read_data = record_head[1];
      RegRecWord + 12'h8: read_data = record_head[2];
      RegRecWord + 12'hc: read_data = record_head[3];
      RegRecPop: writable = 1'b1;
      RegPerfCtrl: writable = 1'b1;
      default: begin
        mapped = 1'b0;
        if (addr >= RegErrCount && addr < RegErrCount + 12'h20 && addr[1:0] == 2'b00) begin
          mapped = 1'b1;
          read_data = error_count[addr[4:2]];
        end
        for (int k = 0; k < NumPerf; k++) begin
          if (addr == PerfAddr[k]) begin
            mapped = 1'b1;
            read_data = perf_low[k];
            perf_low_read[k] = 1'b1;
          end
          if (addr == PerfAddr[k] + 12'h4) begin
            mapped = 1'b1;
            read_data = perf_high[k];
          end
        end
      end
    endcase
  end

  // Write strobes
  logic write;

  assign write = access && apb_rsp_o.pready && apb_req_i.pwrite && !apb_rsp_o.pslverr;
  assign record_pop = write && addr == RegRecPop;
  assign perf_clear = write && addr == RegPerfCtrl && apb_req_i.pwdata[0];

  // Response
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_rsp_o <= '0;
      perf_high <= '0;
    end else if (capture) begin
      apb_rsp_o.prdata  <= apb_req_i.pwrite ? 32'd0 : read_data;
      apb_rsp_o.pslverr <= !mapped || (apb_req_i.pwrite && !writable);
      apb_rsp_o.pready  <= 1'b1;
      if (!apb_req_i.pwrite) begin
        for (int k = 0; k < NumPerf; k++) begin
          if (perf_low_read[k]) perf_high[k] <= perf_upper[k] + 32'(perf_carry[k]);
        end
      end
    end else if (access) begin
      apb_rsp_o.pready <= 1'b1;
    end else begin
      apb_rsp_o <= '0;
    end
  end

  // Control registers
  logic local_start;

  assign local_start = write && addr == RegCtrl && apb_req_i.pwdata[CtrlLocalReset] &&
      local_state == LocalIdle;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      policy <= '{merge_en: 1'b1, loadsplit_en: 1'b1, precise: 1'b1};
      ctrl_quiesce <= 1'b0;
      irq_status <= '0;
      irq_enable <= '0;
      watchdog <= WatchdogReset;
      irq_o <= 1'b0;
    end else begin
      if (write && addr == RegCtrl) begin
        policy.merge_en <= apb_req_i.pwdata[CtrlMergeEnable];
        policy.loadsplit_en <= apb_req_i.pwdata[CtrlLoadSplitEnable];
        policy.precise <= apb_req_i.pwdata[CtrlPrecise];
        ctrl_quiesce <= apb_req_i.pwdata[CtrlQuiesce];
      end
      if (write && addr == RegIrqEnable) irq_enable <= apb_req_i.pwdata[5:0];
      if (write && addr == RegWatchdog) watchdog <= apb_req_i.pwdata[15:0];

      // New events win over clears
      if (write && addr == RegIrqStatus)
        irq_status <= (irq_status & ~apb_req_i.pwdata[5:0]) | irq_set;
      else irq_status <= irq_status | irq_set;

      irq_o <= |(irq_status & irq_enable);
    end
  end

  assign policy_o = policy;
  assign watchdog_limit_o = watchdog;

  // Idle must hold for two cycles, because a hand-off between two units can
  // leave one cycle in which neither shows the work as busy.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) core_idle_q <= 1'b0;
    else core_idle_q <= core_idle_i;
  end

  // Local-reset sequence
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      local_state <= LocalIdle;
      local_count <= '0;
      quiesce_o <= 1'b0;
      abort_o <= 1'b0;
      core_rst_no <= 1'b1;
    end else begin
      quiesce_o <= ctrl_quiesce || local_state != LocalIdle || local_start;
      unique case (local_state)
        LocalIdle: begin
          if (local_start) local_state <= LocalQuiesce;
        end
        LocalQuiesce: begin
          if (quiesced) begin
            local_state <= LocalAbort;
            abort_o <= 1'b1;
          end
        end
        LocalAbort: begin
          if (abort_done_i) begin
            local_state <= LocalHold;
            abort_o <= 1'b0;
            core_rst_no <= 1'b0;
            local_count <= CoreResetCycles - 5'd1;
          end
        end
        LocalHold: begin
          local_count <= local_count - 5'd1;
          if (local_count == '0) begin
            local_state <= LocalRelease;
            core_rst_no <= 1'b1;
            local_count <= ReleaseCycles - 5'd1;
          end
        end
        LocalRelease: begin
          local_count <= local_count - 5'd1;
          if (local_count == '0) local_state <= LocalIdle;
        end
        default: local_state <= LocalIdle;
      endcase
    end
  end

`ifndef SYNTHESIS
  // The checks sample rst_ni through disable iff, which the lint counts as a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_ni) apb_req_i.psel && apb_req_i.penable &&
                   $past(
      rst_ni && apb_req_i.psel && !apb_req_i.penable
  ) |-> apb_rsp_o.pready)
  else $error("gsc_ras: access phase without pready");
  assert property (@(posedge clk) disable iff (!rst_ni) access && !apb_rsp_o.pready |=> apb_rsp_o.pready)
  else $error("gsc_ras: access phase held for more than one wait state");
  assert property (@(posedge clk) disable iff (!rst_ni) abort_o |-> quiesce_o)
  else $error("gsc_ras: abort without quiesce");
  assert property (@(posedge clk) disable iff (!rst_ni) !core_rst_no |-> quiesce_o && !abort_o)
  else $error("gsc_ras: core reset outside the local-reset sequence");
  assert property (@(posedge clk) disable iff (!rst_ni) $fell(core_rst_no) |-> ##16 core_rst_no)
  else $error("gsc_ras: core reset not held for 16 cycles");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
