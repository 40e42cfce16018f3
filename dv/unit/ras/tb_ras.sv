// Unit testbench of gsc_ras
module tb_ras;

  timeunit 1ns; timeprecision 1ps;

  import gsc_pkg::*;

  localparam gsc_cfg_t Cfg = GscFullCfg;
  localparam int NumErrSources = 8 + FetchErrSources + 2 * MaxSlices + NumBanks * MaxSlices + AxiChannels;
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
  // Reference of the error log
  // ---------------------------------------------------------------------------

  // Events reach the holding registers one cycle after they are driven, and a
  // record moves at the earliest in the cycle after that. The room for a move
  // is counted before the pop of the same cycle.
  typedef struct {
    bit irq;
    err_rec_t rec;
  } record_t;

  typedef struct {
    bit valid;
    bit irq;
    err_rec_t rec;
  } holding_t;

  record_t fifo[$];
  holding_t holding[NumErrSources];
  err_evt_t arriving[NumErrSources];
  int urgent_next = 0;
  int plain_next = 0;
  int overflow = 0;
  int unsigned class_count[8];
  bit [5:0] irq_expected;
  int log_cycles = 0;
  int log_mismatches = 0;

  // Counter of each class, as in ERR_COUNT0-7
  function automatic int class_of(err_class_e cls);
    case (cls)
      ErrRfCorrected: return 0;
      ErrRfUncorrected, ErrRfUnconsumed: return 1;
      ErrSmemCorrected, ErrRetCorrected, ErrLineCorrected, ErrTargetCorrected, ErrWdataCorrected:
      return 2;
      ErrSmemUncorrected, ErrRetUncorrected, ErrTargetUncorrected, ErrWdataUncorrected: return 3;
      ErrIcacheParity: return 4;
      ErrL1Parity, ErrLineUncorrected: return 5;
      ErrAxiRead, ErrAxiWrite, ErrAxiFill, ErrAxiStall: return 6;
      default: return 7;
    endcase
  endfunction

  // IRQ_STATUS bit of each class, -1 for a class that raises none
  function automatic int irq_bit_of(err_class_e cls);
    case (cls)
      ErrRfUncorrected, ErrSmemUncorrected, ErrRetUncorrected, ErrTableParity,
          ErrTargetUncorrected, ErrWdataUncorrected:
      return IrqKill;
      ErrAxiRead, ErrAxiWrite, ErrAxiFill, ErrMisaligned, ErrSmemRange, ErrInvalidOp:
      return IrqFault;
      ErrWatchdog, ErrAxiStall: return IrqWatchdog;
      ErrBarrier: return IrqBarrier;
      ErrLaunch: return IrqLaunch;
      default: return -1;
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

  function automatic logic [31:0] word0_of(err_rec_t rec);
    return {2'b00, rec.cls, rec.warp, rec.cta, rec.lane, rec.syndrome, rec.resp};
  endfunction

  function automatic void model_reset();
    fifo.delete();
    foreach (holding[i]) holding[i] = '{valid: 1'b0, irq: 1'b0, rec: '0};
    foreach (arriving[i]) arriving[i] = '0;
    urgent_next = 0;
    plain_next = 0;
    overflow = 0;
    foreach (class_count[k]) class_count[k] = 0;
    irq_expected = '0;
  endfunction

  function automatic bit pop_seen();
    return apb_req.psel && apb_req.penable && apb_rsp.pready && apb_req.pwrite &&
        !apb_rsp.pslverr && apb_req.paddr == RegRecPop;
  endfunction

  // One cycle: moves, the pop, then the records that arrive
  function automatic void model_step();
    bit moved[NumErrSources];
    int free = Depth - fifo.size();
    bit pop = pop_seen() && fifo.size() != 0;
    int moves = 0;
    int last = -1;

    foreach (moved[i]) moved[i] = 1'b0;
    for (int k = 0; k < NumErrSources && moves < 2; k++) begin
      int i = (urgent_next + k) % NumErrSources;
      if (holding[i].valid && holding[i].irq && free - moves > 0) begin
        fifo.push_back('{irq: 1'b1, rec: holding[i].rec});
        moved[i] = 1'b1;
        moves++;
        last = i;
      end
    end
    if (last >= 0) urgent_next = (last + 1) % NumErrSources;

    last = -1;
    for (int k = 0; k < NumErrSources && moves < 2; k++) begin
      int i = (plain_next + k) % NumErrSources;
      if (holding[i].valid && !holding[i].irq && free - moves > FreeReserveModel) begin
        fifo.push_back('{irq: 1'b0, rec: holding[i].rec});
        moved[i] = 1'b1;
        moves++;
        last = i;
      end
    end
    if (last >= 0) plain_next = (last + 1) % NumErrSources;

    if (pop) void'(fifo.pop_front());

    for (int i = 0; i < NumErrSources; i++) begin
      if (moved[i]) holding[i].valid = 1'b0;
      if (arriving[i].valid) begin
        class_count[class_of(arriving[i].rec.cls)]++;
        if (arriving[i].irq && irq_bit_of(arriving[i].rec.cls) >= 0) begin
          irq_expected[irq_bit_of(arriving[i].rec.cls)] = 1'b1;
        end
        if (holding[i].valid && holding[i].irq) begin
          if (arriving[i].irq) begin
            overflow++;
            irq_expected[IrqOverflow] = 1'b1;
          end
        end else begin
          holding[i] = '{valid: 1'b1, irq: arriving[i].irq, rec: arriving[i].rec};
        end
      end
      arriving[i] = err[i];
    end
  endfunction

  // Record count and head record against the reference in every cycle
  function automatic void model_compare();
    bit same = dut.record_count == 5'(fifo.size());
    if (same && fifo.size() != 0) begin
      same = dut.record_head[0] == word0_of(fifo[0].rec) && dut.record_head[1] == fifo[0].rec.pc &&
          dut.record_head[2] == fifo[0].rec.addr && dut.record_head[3][31] == fifo[0].irq;
    end
    log_cycles++;
    if (!same) begin
      log_mismatches++;
      if (log_mismatches <= 10) begin
        check(1'b0, $sformatf(
              "record log: count %0d, expected %0d; head %08h pc %08h",
              dut.record_count,
              fifo.size(),
              dut.record_head[0],
              dut.record_head[1]
              ));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_ni) model_reset();
    else begin
      model_compare();
      model_step();
    end
  end

  // One cycle of events
  task automatic send(err_evt_t events[$]);
    err = '0;
    foreach (events[i]) err[i] = events[i];
    cycles(1);
    err = '0;
    cycles(3);
  endtask

  // Wait until every record that can move has moved
  task automatic settle();
    cycles(NumErrSources + 8);
  endtask

  task automatic check_log(string what);
    settle();
    read_expect(RegRecStatus, {16'(overflow), 11'b0, 5'(fifo.size())}, {what, ": record status"});
    for (int k = 0; k < 8; k++) begin
      read_expect(RegErrCount + 12'(4 * k), class_count[k], $sformatf("%s: counter %0d", what, k));
    end
    read_expect(RegIrqStatus, 32'(irq_expected), {what, ": interrupt status"});
  endtask

  // The reference pops when it sees the write
  task automatic pop_and_check(string what);
    logic [31:0] data;
    if (fifo.size() == 0) begin
      read_expect(RegRecWord, '0, {what, ": empty word 0"});
    end else begin
      record_t r = fifo[0];
      read_expect(RegRecWord, word0_of(r.rec), {what, ": word 0"});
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

  // Gate monitor of the local reset
  bit   gates_closed_expected = 0;
  int   gates_open_cycles = 0;
  time  first_open_time = 0;
  int   abort_pulses = 0;
  logic abort_last = 1'b0;

  always @(posedge clk) begin
    if (rst_ni) begin
      if (gates_closed_expected && !quiesce) begin
        if (gates_open_cycles == 0) first_open_time = $time;
        gates_open_cycles++;
      end
      if (abort && !abort_last) abort_pulses++;
      abort_last <= abort;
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
    int first_of_cycle;
    // Plain records stop at four free entries
    for (int i = 0; i < 14; i++) begin
      ev.delete();
      ev.push_back('{valid: 1'b1, irq: 1'b0, rec: make_rec(ErrRfCorrected, n++)});
      send(ev);
    end
    settle();
    check(fifo.size() == Depth - FreeReserveModel, "reference keeps four entries free");
    check(overflow == 0, "reference drops no plain record");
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
    first_of_cycle = n;
    ev.delete();
    for (int i = 0; i < NumErrSources; i++) begin
      ev.push_back('{valid: 1'b1, irq: (i % 3 == 0),
                   rec: make_rec((i % 3 == 0) ? ErrAxiRead : ErrL1Parity, n++)});
    end
    send(ev);
    check_log("one cycle of every source");
    // Records of the cycle, told apart by their PC, carry one stamp
    begin
      logic [31:0] pc;
      logic [31:0] data;
      logic [15:0] stamp;
      int of_cycle = 0;
      int other_stamps = 0;
      while (fifo.size() != 0) begin
        read_value(RegRecWord + 12'h4, pc);
        read_value(RegRecWord + 12'hc, data);
        if (pc >= make_rec(ErrAxiRead, first_of_cycle).pc && pc < make_rec(ErrAxiRead, n).pc) begin
          if (of_cycle == 0) stamp = data[15:0];
          else if (data[15:0] != stamp) other_stamps++;
          of_cycle++;
        end
        pop_and_check("drain");
      end
      check(of_cycle == NumErrSources && other_stamps == 0, $sformatf(
            "%0d records of one cycle, %0d with another stamp", of_cycle, other_stamps));
    end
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
    for (int c = int'(ErrRfCorrected); c <= int'(ErrWdataUncorrected); c++) begin
      ev.delete();
      ev.push_back('{valid: 1'b1, irq: 1'b0, rec: make_rec(err_class_e'(c), c)});
      send(ev);
      if (fifo.size() > 8) pop_and_check("pop during the class sweep");
    end
    check_log("class sweep");
    while (fifo.size() != 0) pop_and_check("drain class sweep");
  endtask

  // Pop the head record and count it when it is the one looked for
  task automatic pop_and_find(err_rec_t wanted, ref int found, input string what);
    logic [31:0] data;
    read_value(RegRecWord, data);
    if (data == word0_of(wanted)) begin
      read_expect(RegRecWord + 12'h4, wanted.pc, {what, ": PC of the record looked for"});
      read_value(RegRecWord + 12'hc, data);
      check(data[31], {what, ": record looked for raised the interrupt"});
      found++;
    end
    pop_and_check(what);
  endtask

  // Two sources log corrected errors in every cycle for 100 cycles, and one of
  // them finds a double-bit error in cycle kill_cycle. Its record and the kill
  // interrupt must arrive whatever the corrected records did to the FIFO.
  task automatic test_kill_beside_corrected(int kill_cycle, int pops, string what);
    localparam int First = 3;
    localparam int Second = NumErrSources - 2;
    err_rec_t kill = make_rec(ErrRfUncorrected, 77 + kill_cycle);
    logic [31:0] rf_corrected;
    logic [31:0] rf_uncorrected;
    logic [31:0] shared_corrected;
    logic [31:0] data;
    int found = 0;

    read_value(RegErrCount, rf_corrected);
    read_value(RegErrCount + 12'h4, rf_uncorrected);
    read_value(RegErrCount + 12'h8, shared_corrected);
    fork
      begin
        for (int c = 0; c < 100; c++) begin
          err = '0;
          err[First] = '{valid: 1'b1, irq: 1'b0, rec: make_rec(ErrRfCorrected, 1000 + c)};
          err[Second] = '{valid: 1'b1, irq: 1'b0, rec: make_rec(ErrSmemCorrected, 3000 + c)};
          if (c == kill_cycle) err[First] = '{valid: 1'b1, irq: 1'b1, rec: kill};
          cycles(1);
        end
        err = '0;
      end
      begin
        for (int k = 0; k < pops; k++) begin
          if (fifo.size() != 0) pop_and_find(kill, found, {what, ": pop during traffic"});
          else cycles(1);
        end
      end
    join
    check_log(what);

    read_expect(RegErrCount, rf_corrected + 99, {what, ": RF corrected count"});
    read_expect(RegErrCount + 12'h4, rf_uncorrected + 1, {what, ": RF uncorrected count"});
    read_expect(RegErrCount + 12'h8, shared_corrected + 100, {what, ": shared corrected count"});
    read_value(RegIrqStatus, data);
    check(data[IrqKill] && !data[IrqOverflow], {what, ": kill interrupt"});
    while (fifo.size() != 0) pop_and_find(kill, found, {what, ": drain"});
    check(found == 1, $sformatf("%s: kill record found %0d times", what, found));
    write_expect(RegIrqStatus, 32'h3f, 1'b0, "clear interrupt status");
    irq_expected = '0;
  endtask

  // Random traffic from a random set of sources, with pops beside it
  task automatic test_random(int rounds);
    for (int round = 0; round < rounds; round++) begin
      int rate = (round % 3 == 0) ? 3 : (round % 3 == 1) ? 25 : 70;
      int pops = $urandom_range(60);
      logic [NumErrSources-1:0] active;
      for (int i = 0; i < NumErrSources; i++) active[i] = $urandom_range(3) != 0;
      fork
        begin
          for (int c = 0; c < 200; c++) begin
            err = '0;
            for (int i = 0; i < NumErrSources; i++) begin
              if (active[i] && $urandom_range(99) < rate) begin
                err_class_e cls = err_class_e'($urandom_range(1, int'(ErrWdataUncorrected)));
                err[i] = '{valid: 1'b1, irq: irq_bit_of(cls) >= 0, rec: make_rec(cls, $urandom)};
              end
            end
            cycles(1);
          end
          err = '0;
        end
        begin
          for (int k = 0; k < pops; k++) begin
            if (fifo.size() != 0 && $urandom_range(3) != 0) pop_and_check("pop in random traffic");
            else cycles($urandom_range(1, 6));
          end
        end
      join
      check_log($sformatf("random round %0d", round));
      while (fifo.size() != 0) pop_and_check("drain random traffic");
      check_log($sformatf("random round %0d drained", round));
      write_expect(RegIrqStatus, 32'h3f, 1'b0, "clear interrupt status");
      irq_expected = '0;
    end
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

  // CTRL.quiesce is written 0 at one step of a local reset, or left at 1
  // through it. The gates stay closed until CTRL.local_reset reads 0 and then
  // follow CTRL.quiesce. They may open in the access phase of the first read
  // that returns 0, whose last edge the monitor samples before the read ends.
  typedef enum int {
    WriteAtStart,
    WriteInQuiesceWait,
    WriteInAbort,
    WriteInCoreReset,
    QuiesceKept
  } ctrl_step_e;

  task automatic local_reset_with_ctrl_write(ctrl_step_e step);
    logic [31:0] data;
    int n;
    int pulses_before;
    int aborts_before;
    int resets;
    int aborts;
    bit kept;
    string what;
    what = step.name();
    kept = step == QuiesceKept;
    pulses_before = reset_pulses;
    aborts_before = abort_pulses;
    gates_open_cycles = 0;

    // Quiesce, then the local reset
    write_expect(RegCtrl, 32'h17, 1'b0, {what, ": quiesce"});
    core_idle = 1'b0;
    write_expect(RegCtrl, step == WriteAtStart ? 32'h27 : 32'h37, 1'b0, {what, ": start"});
    gates_closed_expected = 1;

    // Quiesce wait
    if (step == WriteInQuiesceWait) begin
      cycles(3);
      write_expect(RegCtrl, 32'h07, 1'b0, {what, ": quiesce cleared"});
    end
    cycles(20);
    check(!abort && core_rst_n && abort_pulses == aborts_before, {what, ": abort while busy"});
    core_idle = 1'b1;

    // Abort reports
    n = 0;
    while (!abort && n < 50) begin
      cycles(1);
      n++;
    end
    check(abort, {what, ": abort once idle"});
    if (step == WriteInAbort) begin
      write_expect(RegCtrl, 32'h07, 1'b0, {what, ": quiesce cleared"});
      check(abort && core_rst_n, {what, ": write landed before the abort ended"});
    end

    // Core reset hold
    n = 0;
    while (core_rst_n && n < 50) begin
      cycles(1);
      n++;
    end
    check(!core_rst_n, {what, ": core reset"});
    if (step == WriteInCoreReset) begin
      write_expect(RegCtrl, 32'h07, 1'b0, {what, ": quiesce cleared"});
      check(!core_rst_n, {what, ": write landed in the core reset"});
    end

    // End of the sequence
    n = 0;
    do begin
      read_value(RegCtrl, data);
      n++;
    end while (data[5] && n < 40);
    gates_closed_expected = 0;
    check(gates_open_cycles == 0 || (gates_open_cycles == 1 && first_open_time == $time - 1),
          $sformatf("%s: gates open %0d cycles during the local reset", what, gates_open_cycles));
    resets = reset_pulses - pulses_before;
    aborts = abort_pulses - aborts_before;
    check(resets == 1 && aborts == 1, $sformatf("%s: %0d resets %0d aborts", what, resets, aborts));
    check(data == (kept ? 32'h17 : 32'h07), $sformatf("%s: CTRL after the reset %08h", what, data));

    // Gates follow CTRL.quiesce
    cycles(2);
    check(quiesce == kept, $sformatf("%s: gates after the reset %0d", what, quiesce));
    read_expect(RegStatus, {11'b0, 5'd3, 13'b0, 2'b10, kept}, {what, ": STATUS after the reset"});
    cycles(20);
    resets = reset_pulses - pulses_before;
    aborts = abort_pulses - aborts_before;
    check(quiesce == kept && resets == 1 && aborts == 1, {what, ": settled after the reset"});
    if (kept) begin
      write_expect(RegCtrl, 32'h07, 1'b0, {what, ": resume"});
      cycles(2);
      check(!quiesce, {what, ": resumed"});
    end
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
    test_kill_beside_corrected(50, 0, "kill with the FIFO held full");
    test_kill_beside_corrected(0, 20, "kill in the first cycle");
    test_kill_beside_corrected(99, 40, "kill in the last cycle");
    test_random(9);
    test_perf();
    test_local_reset();
    local_reset_with_ctrl_write(WriteAtStart);
    local_reset_with_ctrl_write(WriteInQuiesceWait);
    local_reset_with_ctrl_write(WriteInAbort);
    local_reset_with_ctrl_write(WriteInCoreReset);
    local_reset_with_ctrl_write(QuiesceKept);
    test_rst_mid_traffic();
    test_access_across_reset();
    check(
        log_cycles > 5000 && log_mismatches == 0, $sformatf(
        "record log against its reference: %0d mismatches in %0d cycles", log_mismatches, log_cycles
        ));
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
