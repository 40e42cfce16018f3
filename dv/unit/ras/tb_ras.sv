// Unit testbench of gsc_ras
module tb_ras;

  timeunit 1ns; timeprecision 1ps;

  import gsc_pkg::*;

  localparam gsc_cfg_t Cfg = GscFullCfg;
  localparam int NumErrSources = 5 + FetchErrSources + 3 * MaxSlices + AxiChannels;
  localparam int Depth = 16;
  localparam int FreeReserveModel = 4;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;
  policy_t policy;
  logic quiesce;
  logic core_idle;
  logic abort;
  logic abort_done;
  logic core_rst_n;
  err_evt_t [NumErrSources-1:0] err;
  perf_evt_t [MaxSlices-1:0] perf;
  logic perf_lsplit;
  logic [15:0] watchdog_limit;
  logic [4:0] resident;

  gsc_ras #(
      .Cfg(Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t),
      .NumErrSources(NumErrSources)
  ) dut (
      .clk,
      .rst_ni,
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .irq_o           (irq),
      .policy_o        (policy),
      .quiesce_o       (quiesce),
      .core_idle_i     (core_idle),
      .abort_o         (abort),
      .abort_done_i    (abort_done),
      .core_rst_no     (core_rst_n),
      .err_i           (err),
      .perf_i          (perf),
      .perf_lsplit_i   (perf_lsplit),
      .watchdog_limit_o(watchdog_limit),
      .resident_i      (resident)
  );

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  // ---------------------------------------------------------------------------
  // APB driver
  // ---------------------------------------------------------------------------

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata, output bit error);
    int waits = 0;
    apb_req.paddr = addr;
    apb_req.pwrite = write;
    apb_req.pwdata = wdata;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    cycles(1);
    apb_req.penable = 1'b1;
    #0;
    while (!apb_rsp.pready) begin
      cycles(1);
      waits++;
    end
    check(waits <= 1, $sformatf("%0d wait states at %03h", waits, addr));
    rdata = apb_rsp.prdata;
    error = apb_rsp.pslverr;
    cycles(1);
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic read_expect(logic [11:0] addr, logic [31:0] expected, string what);
    logic [31:0] data;
    bit error;
    apb(1'b0, addr, '0, data, error);
    check(!error && data == expected, $sformatf(
          "%s (%03h): read %08h err %0d, expected %08h", what, addr, data, error, expected));
  endtask

  task automatic write_expect(logic [11:0] addr, logic [31:0] data, bit expect_error, string what);
    logic [31:0] unused;
    bit error;
    apb(1'b1, addr, data, unused, error);
    check(error == expect_error, $sformatf(
          "%s (%03h): pslverr %0d, expected %0d", what, addr, error, expect_error));
  endtask

  task automatic read_value(logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb(1'b0, addr, '0, data, error);
    check(!error, $sformatf("read of %03h failed", addr));
  endtask

  // ---------------------------------------------------------------------------
  // Model of the error log
  // ---------------------------------------------------------------------------

  typedef struct {
    bit irq;
    err_rec_t rec;
  } record_t;

  record_t fifo[$];
  int overflow = 0;
  int unsigned class_count[8];
  bit [5:0] irq_expected;

  function automatic int class_of(err_class_e cls);
    case (cls)
      ErrRfCorrected: return 0;
      ErrRfUncorrected, ErrRfUnconsumed: return 1;
      ErrSmemCorrected, ErrRetCorrected: return 2;
      ErrSmemUncorrected, ErrRetUncorrected: return 3;
      ErrIcacheParity: return 4;
      ErrL1Parity: return 5;
      ErrAxiRead, ErrAxiWrite, ErrAxiFill, ErrAxiStall: return 6;
      default: return 7;
    endcase
  endfunction

  function automatic int irq_bit_of(err_class_e cls);
    case (cls)
      ErrRfUncorrected, ErrSmemUncorrected, ErrRetUncorrected, ErrRfUnconsumed, ErrTableParity:
      return IrqKill;
      ErrWatchdog, ErrAxiStall: return IrqWatchdog;
      ErrBarrier: return IrqBarrier;
      ErrLaunch: return IrqLaunch;
      default: return IrqFault;
    endcase
  endfunction

  function automatic err_rec_t make_rec(err_class_e cls, int n);
    err_rec_t rec;
    rec.cls = cls;
    rec.warp = warp_t'(n * 5);
    rec.cta = cta_t'(n);
    rec.lane = 5'(n * 3);
    rec.syndrome = 7'(n * 11);
    rec.resp = 2'(n);
    rec.pc = 32'h100 + 32'(n * 8);
    rec.addr = 32'h8000_0000 + 32'(n * 4);
    return rec;
  endfunction

  // One cycle of events, with irq records written ahead of the others
  task automatic send(err_evt_t events[$]);
    int free = Depth - fifo.size();
    int dropped_before = overflow;
    err = '0;
    foreach (events[i]) err[i] = events[i];
    cycles(1);
    err = '0;
    foreach (events[i]) begin
      class_count[class_of(events[i].rec.cls)]++;
      if (events[i].irq) irq_expected[irq_bit_of(events[i].rec.cls)] = 1'b1;
    end
    foreach (events[i]) begin
      if (events[i].irq) begin
        if (free > 0) begin
          fifo.push_back(record_t'{irq: 1'b1, rec: events[i].rec});
          free--;
        end else overflow++;
      end
    end
    foreach (events[i]) begin
      if (!events[i].irq) begin
        if (free > FreeReserveModel) begin
          fifo.push_back(record_t'{irq: 1'b0, rec: events[i].rec});
          free--;
        end
      end
    end
    if (overflow != dropped_before) irq_expected[IrqOverflow] = 1'b1;
    cycles(3);
  endtask

  task automatic check_log(string what);
    logic [31:0] data;
    read_expect(RegRecStatus, {16'(overflow), 11'b0, 5'(fifo.size())}, {what, ": record status"});
    for (int k = 0; k < 8; k++) begin
      read_expect(RegErrCount + 12'(4 * k), class_count[k], $sformatf("%s: counter %0d", what, k));
    end
    read_expect(RegIrqStatus, 32'(irq_expected), {what, ": interrupt status"});
  endtask

  task automatic pop_and_check(string what);
    logic [31:0] data;
    if (fifo.size() == 0) begin
      read_expect(RegRecWord, '0, {what, ": empty word 0"});
    end else begin
      record_t r = fifo.pop_front();
      read_expect(RegRecWord, {
                  2'b00, r.rec.cls, r.rec.warp, r.rec.cta, r.rec.lane, r.rec.syndrome, r.rec.resp},
                  {what, ": word 0"});
      read_expect(RegRecWord + 12'h4, r.rec.pc, {what, ": word 1"});
      read_expect(RegRecWord + 12'h8, r.rec.addr, {what, ": word 2"});
      read_value(RegRecWord + 12'hc, data);
      check(data[31] == r.irq && data[30:16] == '0, {what, ": word 3"});
      write_expect(RegRecPop, 32'h0, 1'b0, {what, ": pop"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Core model for the local reset
  // ---------------------------------------------------------------------------

  int abort_delay = -1;
  int reset_low = 0;
  int reset_pulses = 0;

  always @(posedge clk) begin
    if (!rst_ni) begin
      abort_delay <= -1;
      abort_done  <= 1'b0;
      reset_low   <= 0;
    end else begin
      if (abort && !abort_done && abort_delay < 0) abort_delay <= 5;
      else if (abort_delay > 0) abort_delay <= abort_delay - 1;
      else if (abort_delay == 0) begin
        abort_done  <= 1'b1;
        abort_delay <= -1;
      end
      if (!core_rst_n) begin
        if (reset_low == 0) check(abort_done, "core reset before abort done");
        reset_low <= reset_low + 1;
      end else if (reset_low != 0) begin
        check(reset_low == 16, $sformatf("core reset held %0d cycles", reset_low));
        reset_pulses <= reset_pulses + 1;
        reset_low <= 0;
        abort_done <= 1'b0;
      end
      if (abort) check(quiesce, "abort without quiesce");
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_values();
    logic [31:0] data;
    read_expect(RegId, GscIdValue, "ID");
    read_expect(RegConfig, {16'(Cfg.warps_per_slice), 16'(Cfg.num_slices)}, "CONFIG");
    read_expect(RegCtrl, 32'h7, "CTRL");
    read_expect(RegStatus, {11'b0, 5'd3, 13'b0, 1'b1, 1'b0, 1'b0}, "STATUS");
    read_expect(RegIrqStatus, '0, "IRQ_STATUS");
    read_expect(RegIrqEnable, '0, "IRQ_ENABLE");
    read_expect(RegWatchdog, Cfg.watchdog_reset, "WATCHDOG");
    for (int k = 0; k < 8; k++) read_expect(RegErrCount + 12'(4 * k), '0, "error counter");
    read_expect(RegRecStatus, '0, "REC_STATUS");
    for (int k = 0; k < 4; k++) read_expect(RegRecWord + 12'(4 * k), '0, "record word");
    read_expect(RegRecPop, '0, "REC_POP");
    read_expect(RegPerfCtrl, '0, "PERF_CTRL");
    for (int k = 1; k < 5; k++) begin
      read_expect(RegPerfCycles + 12'(8 * k), '0, "perf low");
      read_expect(RegPerfCycles + 12'(8 * k + 4), '0, "perf high");
    end
    read_expect(RegPerfLsplits, '0, "PERF_LSPLITS low");
    read_expect(RegPerfLsplits + 12'h4, '0, "PERF_LSPLITS high");
    read_expect(RegPerfHolds, '0, "PERF_HOLDS low");
    read_expect(RegPerfHolds + 12'h4, '0, "PERF_HOLDS high");
    read_expect(RegPerfMemstalls, '0, "PERF_MEMSTALLS low");
    read_expect(RegPerfMemstalls + 12'h4, '0, "PERF_MEMSTALLS high");
    read_value(RegPerfCycles, data);
    check(data > 0 && data < 2000, $sformatf("cycle counter %0d after reset", data));
    check(policy == policy_t'{merge_en: 1'b1, loadsplit_en: 1'b1, precise: 1'b1},
          "policy at reset");
    check(watchdog_limit == 16'(Cfg.watchdog_reset), "watchdog limit at reset");
    check(!quiesce && !abort && core_rst_n && !irq, "control outputs at reset");
  endtask

  task automatic test_access();
    logic [11:0] read_only[$] = '{
        RegId,
        RegConfig,
        RegStatus,
        RegErrCount,
        RegErrCount + 12'h1c,
        RegRecStatus,
        RegRecWord,
        RegRecWord + 12'hc,
        RegPerfCycles,
        RegPerfCycles + 12'h4,
        RegPerfStalls + 12'h4,
        RegPerfLsplits,
        RegPerfHolds + 12'h4,
        RegPerfMemstalls,
        RegPerfMemstalls + 12'h4
    };
    logic [11:0] unmapped[$] = '{
        12'h01c,
        12'h058,
        12'h07c,
        12'h0b4,
        12'h0c8,
        12'hffc,
        12'h002,
        12'h021
    };
    logic [31:0] data;
    bit error;
    foreach (read_only[i]) write_expect(read_only[i], 32'hffff_ffff, 1'b1, "write to read-only");
    read_expect(RegId, GscIdValue, "ID after write");
    read_expect(RegConfig, {16'(Cfg.warps_per_slice), 16'(Cfg.num_slices)}, "CONFIG after write");
    foreach (unmapped[i]) begin
      apb(1'b0, unmapped[i], '0, data, error);
      check(error, $sformatf("read of unmapped %03h", unmapped[i]));
      write_expect(unmapped[i], 32'h1, 1'b1, "write to unmapped");
    end

    write_expect(RegCtrl, 32'h5, 1'b0, "CTRL write");
    read_expect(RegCtrl, 32'h5, "CTRL readback");
    check(policy == policy_t'{merge_en: 1'b1, loadsplit_en: 1'b0, precise: 1'b1},
          "policy follows CTRL");
    write_expect(RegCtrl, 32'h7, 1'b0, "CTRL restore");
    write_expect(RegIrqEnable, 32'hffff_ffff, 1'b0, "IRQ_ENABLE write");
    read_expect(RegIrqEnable, 32'h3f, "IRQ_ENABLE keeps six bits");
    write_expect(RegIrqEnable, 32'h0, 1'b0, "IRQ_ENABLE clear");
    write_expect(RegWatchdog, 32'habcd_1234, 1'b0, "WATCHDOG write");
    read_expect(RegWatchdog, 32'h1234, "WATCHDOG keeps 16 bits");
    check(watchdog_limit == 16'h1234, "watchdog limit output");
    write_expect(RegWatchdog, Cfg.watchdog_reset, 1'b0, "WATCHDOG restore");
  endtask

  task automatic test_irq();
    err_evt_t ev[$];
    err_class_e classes[$] = '{
        ErrRfUncorrected,
        ErrAxiWrite,
        ErrWatchdog,
        ErrBarrier,
        ErrLaunch,
        ErrTableParity,
        ErrInvalidOp
    };
    foreach (classes[i]) begin
      ev.delete();
      ev.push_back('{valid: 1'b1, irq: 1'b1, rec: make_rec(classes[i], i)});
      send(ev);
    end
    check_log("interrupt classes");
    check(!irq, "interrupt with every enable clear");
    write_expect(RegIrqEnable, 32'(1 << IrqBarrier), 1'b0, "enable barrier");
    cycles(2);
    check(irq, "interrupt with barrier enabled");
    write_expect(RegIrqStatus, 32'(1 << IrqBarrier), 1'b0, "W1C barrier");
    irq_expected[IrqBarrier] = 1'b0;
    cycles(2);
    check(!irq, "interrupt after the barrier bit was cleared");
    read_expect(RegIrqStatus, 32'(irq_expected), "W1C leaves the other bits");
    write_expect(RegIrqStatus, 32'h0, 1'b0, "W1C of nothing");
    read_expect(RegIrqStatus, 32'(irq_expected), "zero write clears nothing");
    write_expect(RegIrqEnable, 32'h3f, 1'b0, "enable all");
    cycles(2);
    check(irq, "interrupt with every enable set");
    write_expect(RegIrqStatus, 32'h3f, 1'b0, "W1C all");
    irq_expected = '0;
    cycles(2);
    check(!irq, "interrupt after clearing all");
    while (fifo.size() != 0) pop_and_check("drain interrupt records");
  endtask

  task automatic test_records();
    err_evt_t ev[$];
    int n = 0;
    // Plain records stop at four free entries
    for (int i = 0; i < 14; i++) begin
      ev.delete();
      ev.push_back('{valid: 1'b1, irq: 1'b0, rec: make_rec(ErrRfCorrected, n++)});
      send(ev);
    end
    check(fifo.size() == Depth - FreeReserveModel, "model keeps four entries free");
    check(overflow == 0, "model drops no plain record");
    check_log("plain records");
    // Records with irq take the reserve
    for (int i = 0; i < 6; i++) begin
      ev.delete();
      ev.push_back('{valid: 1'b1, irq: 1'b1, rec: make_rec(ErrSmemUncorrected, n++)});
      send(ev);
    end
    check_log("full with irq records");
    for (int i = 0; i < 3; i++) pop_and_check("pop three");
    check_log("after three pops");

    // Many sources in one cycle, mixed
    ev.delete();
    for (int i = 0; i < NumErrSources; i++) begin
      ev.push_back('{valid: 1'b1, irq: (i % 3 == 0),
                   rec: make_rec((i % 3 == 0) ? ErrAxiRead : ErrL1Parity, n++)});
    end
    send(ev);
    check_log("one cycle of every source");
    while (fifo.size() != 0) pop_and_check("drain");
    pop_and_check("empty pop");
    check_log("drained");

    ev.delete();
    for (int i = 0; i < NumErrSources; i++) begin
      ev.push_back('{valid: 1'b1, irq: (i % 2 == 1),
                   rec: make_rec((i % 2 == 1) ? ErrBarrier : ErrIcacheParity, n++)});
    end
    send(ev);
    send(ev);
    check_log("two cycles of every source");
    while (fifo.size() != 0) pop_and_check("drain again");
    write_expect(RegIrqStatus, 32'h3f, 1'b0, "clear interrupt status");
    irq_expected = '0;
  endtask

  // Every class once, for the counter mapping
  task automatic test_classes();
    err_evt_t ev[$];
    for (int c = int'(ErrRfCorrected); c <= int'(ErrAxiStall); c++) begin
      ev.delete();
      ev.push_back('{valid: 1'b1, irq: 1'b0, rec: make_rec(err_class_e'(c), c)});
      send(ev);
      if (fifo.size() > 8) pop_and_check("pop during the class sweep");
    end
    check_log("class sweep");
    while (fifo.size() != 0) pop_and_check("drain class sweep");
  endtask

  task automatic test_perf();
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] first;
    logic [31:0] second;
    int issues = 0;
    int lanes = 0;
    int gangs = 0;
    int stalls = 0;
    int holds = 0;
    int memstalls = 0;
    int lsplits = 0;
    write_expect(RegPerfCtrl, 32'h1, 1'b0, "clear counters");
    read_expect(RegPerfIssues, '0, "issues cleared");
    read_value(RegPerfCycles, first);
    for (int c = 0; c < 200; c++) begin
      for (int s = 0; s < MaxSlices; s++) begin
        perf[s].issue = ((c + s) % 3) != 0;
        perf[s].lanes = perf[s].issue ? 4'((c * 7 + s) % 9) : 4'd0;
        perf[s].gang  = perf[s].issue && (c % 5 == 0);
        perf[s].stall = !perf[s].issue && (c % 2 == 0);
        perf[s].hold  = !perf[s].issue && ((c + 2 * s) % 4 != 1);
        perf[s].memstall = !perf[s].issue && ((c + s) % 5 == 2);
        issues += perf[s].issue;
        lanes += perf[s].lanes;
        gangs += perf[s].gang;
        stalls += perf[s].stall;
        holds += perf[s].hold;
        memstalls += perf[s].memstall;
      end
      perf_lsplit = (c % 7 == 3) || (c % 11 == 0);
      lsplits += perf_lsplit;
      cycles(1);
    end
    perf = '0;
    perf_lsplit = 1'b0;
    cycles(3);
    read_expect(RegPerfIssues, issues, "slice issues");
    read_expect(RegPerfLanes, lanes, "active lane issues");
    read_expect(RegPerfGang, gangs, "gang issues");
    read_expect(RegPerfStalls, stalls, "collector stalls");
    read_expect(RegPerfLsplits, lsplits, "load splits");
    read_expect(RegPerfHolds, holds, "ordered-path holds");
    read_expect(RegPerfMemstalls, memstalls, "memory stalls");
    read_expect(RegPerfMemstalls + 12'h4, '0, "memory stalls high");
    read_expect(RegPerfIssues + 12'h4, '0, "issues high");
    read_expect(RegPerfHolds + 12'h4, '0, "holds high");
    read_value(RegPerfCycles, second);
    check(second - first >= 200 && second - first < 260, $sformatf(
          "cycle counter moved %0d", second - first));

    // High word latched by the low read
    dut.perf_upper[1] = 32'h5;
    dut.perf_low[1] = 32'hffff_fff0;
    perf[0].issue = 1'b1;
    cycles(1);
    read_value(RegPerfIssues, low);
    cycles(40);
    read_value(RegPerfIssues + 12'h4, high);
    check(high == 32'h5 && low >= 32'hffff_fff0, $sformatf("latched %08h_%08h", high, low));
    read_value(RegPerfIssues, low);
    read_value(RegPerfIssues + 12'h4, high);
    check(high == 32'h6, $sformatf("carry into the high word: %08h", high));
    perf = '0;

    // Low reads around the wrap of the cycle counter, including the cycle in
    // which the carry has not yet reached the upper word
    for (int k = 0; k < 8; k++) begin
      dut.perf_upper[0] = 32'h7;
      dut.perf_low[0] = 32'hffff_fffc;
      dut.perf_carry[0] = 1'b0;
      cycles(k);
      read_value(RegPerfCycles, low);
      read_value(RegPerfCycles + 12'h4, high);
      check(high == (low[31] ? 32'h7 : 32'h8), $sformatf("cycles read as %08h_%08h", high, low));
    end
    write_expect(RegPerfCtrl, 32'h0, 1'b0, "perf ctrl without bit 0");
    read_value(RegPerfIssues, low);
    check(low != 0, "a zero write keeps the counters");
    write_expect(RegPerfCtrl, 32'h1, 1'b0, "clear again");
    read_expect(RegPerfIssues, '0, "issues cleared again");
    read_expect(RegPerfIssues + 12'h4, '0, "issues high cleared");

    // Load splits and holds clear with the others
    perf[1].hold = 1'b1;
    perf[2].memstall = 1'b1;
    perf_lsplit = 1'b1;
    cycles(5);
    perf = '0;
    perf_lsplit = 1'b0;
    cycles(3);
    read_value(RegPerfHolds, low);
    check(low == 5, $sformatf("holds before the clear: %0d", low));
    read_value(RegPerfMemstalls, low);
    check(low == 5, $sformatf("memory stalls before the clear: %0d", low));
    read_value(RegPerfLsplits, low);
    check(low == 5, $sformatf("load splits before the clear: %0d", low));
    write_expect(RegPerfCtrl, 32'h1, 1'b0, "clear with holds and splits");
    read_expect(RegPerfLsplits, '0, "load splits cleared");
    read_expect(RegPerfHolds, '0, "holds cleared");
    read_expect(RegPerfMemstalls, '0, "memory stalls cleared");
  endtask

  task automatic test_local_reset();
    logic [31:0] data;
    int n;
    core_idle = 1'b0;
    write_expect(RegCtrl, 32'h17, 1'b0, "quiesce");
    cycles(2);
    check(quiesce, "quiesce output");
    read_expect(RegStatus, {11'b0, 5'd3, 16'b0}, "not quiesced while busy");
    core_idle = 1'b1;
    cycles(1);
    read_expect(RegStatus, {11'b0, 5'd3, 13'b0, 3'b101}, "quiesced");
    write_expect(RegCtrl, 32'h07, 1'b0, "resume");
    cycles(2);
    check(!quiesce, "resumed");

    core_idle = 1'b0;
    write_expect(RegCtrl, 32'h27, 1'b0, "start local reset");
    cycles(1);
    check(quiesce, "local reset quiesces");
    read_expect(RegCtrl, 32'h27, "local reset in progress");
    read_expect(RegStatus, {11'b0, 5'd3, 16'b10}, "status in progress");
    cycles(20);
    check(!abort && core_rst_n, "abort before the core is idle");
    core_idle = 1'b1;
    n = 0;
    while (reset_pulses == 0 && n < 200) begin
      cycles(1);
      n++;
    end
    check(reset_pulses == 1, "one core reset pulse");
    n = 0;
    do begin
      read_value(RegCtrl, data);
      n++;
    end while (data[5] && n < 20);
    check(data == 32'h7, $sformatf("CTRL after local reset %08h", data));
    cycles(2);
    check(!quiesce, "gates open after local reset");
    read_expect(RegWatchdog, Cfg.watchdog_reset, "registers kept over a local reset");
  endtask

  task automatic test_rst_mid_traffic();
    err_evt_t ev[$];
    write_expect(RegIrqEnable, 32'h3f, 1'b0, "enable");
    write_expect(RegWatchdog, 32'h55, 1'b0, "watchdog");
    ev.push_back('{valid: 1'b1, irq: 1'b1, rec: make_rec(ErrWatchdog, 1)});
    send(ev);
    check(irq, "interrupt before reset");
    fork
      begin
        logic [31:0] data;
        bit error;
        apb(1'b1, RegCtrl, 32'h27, data, error);
      end
      begin
        cycles(1);
        rst_ni = 1'b0;
      end
    join
    apb_req = '0;
    cycles(3);
    check(!irq && quiesce == 1'b0 && core_rst_n && !abort, "outputs in reset");
    @(negedge clk);
    rst_ni = 1'b1;
    fifo.delete();
    overflow = 0;
    foreach (class_count[k]) class_count[k] = 0;
    irq_expected = '0;
    read_expect(RegWatchdog, Cfg.watchdog_reset, "first access after reset");
    read_expect(RegCtrl, 32'h7, "CTRL after reset");
    check_log("log after reset");
  endtask

  // An access whose setup phase falls in reset completes after the reset ends,
  // with a wait state and the register's reset value
  task automatic access_across_reset(bit write, logic [11:0] addr, logic [31:0] wdata,
                                     logic [31:0] expected, string what);
    int waits = 0;
    @(negedge clk);
    rst_ni = 1'b0;
    apb_req.paddr = addr;
    apb_req.pwrite = write;
    apb_req.pwdata = wdata;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    @(negedge clk);
    check(!apb_rsp.pready, {what, ": pready in reset"});
    apb_req.penable = 1'b1;
    @(negedge clk);
    check(!apb_rsp.pready, {what, ": pready in reset"});
    rst_ni = 1'b1;
    @(negedge clk);
    while (!apb_rsp.pready && waits < 4) begin
      waits++;
      @(negedge clk);
    end
    check(apb_rsp.pready && waits == 0, $sformatf(
          "%s: %0d cycles without pready after reset", what, waits));
    check(!apb_rsp.pslverr && (write || apb_rsp.prdata == expected), $sformatf(
          "%s: read %08h err %0d, expected %08h", what, apb_rsp.prdata, apb_rsp.pslverr, expected));
    @(negedge clk);
    apb_req = '0;
    cycles(1);
    fifo.delete();
    overflow = 0;
    foreach (class_count[k]) class_count[k] = 0;
    irq_expected = '0;
  endtask

  task automatic test_access_across_reset();
    access_across_reset(1'b0, RegWatchdog, '0, Cfg.watchdog_reset, "read across reset");
    access_across_reset(1'b1, RegWatchdog, 32'h1234, '0, "write across reset");
    read_expect(RegWatchdog, 32'h1234, "write across reset took effect");
    access_across_reset(1'b0, RegCtrl, '0, 32'h7, "CTRL across reset");
    check_log("log after resets");
  endtask

  initial begin
    apb_req = '0;
    err = '0;
    perf = '0;
    perf_lsplit = 1'b0;
    core_idle = 1'b1;
    abort_done = 1'b0;
    resident = 5'd3;
    irq_expected = '0;
    cycles(3);
    rst_ni = 1'b1;
    cycles(2);
    test_reset_values();
    test_access();
    test_irq();
    test_records();
    test_classes();
    test_perf();
    test_local_reset();
    test_rst_mid_traffic();
    test_access_across_reset();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit-ras failed");
    $finish(0);
  end

  initial begin
    #1ms;
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "unit-ras timed out");
  end

endmodule
