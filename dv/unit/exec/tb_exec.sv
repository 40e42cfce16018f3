// Random and edge-operand testbench of the INT, FMA and SFU pipes against host arithmetic
module tb_exec;

  import gsc_pkg::*;

  localparam int PipeIntIndex = 0;
  localparam int PipeFmaIndex = 1;
  localparam int PipeSfuIndex = 2;
  localparam int ResetCycles = 4;

  import "DPI-C" function void tb_seed(longint seed);
  import "DPI-C" function int tb_generate(
    int pipe,
    longint cycle,
    int idle
  );
  import "DPI-C" function int tb_operand(
    int pipe,
    int lane,
    int which
  );
  import "DPI-C" function void tb_observe(
    int pipe,
    int lane,
    int data
  );
  import "DPI-C" function void tb_check(
    int pipe,
    longint cycle,
    int valid,
    int slot,
    int cta,
    int rd,
    int mask,
    int sb_clear
  );
  import "DPI-C" function int tb_outstanding();
  import "DPI-C" function void tb_flush();
  import "DPI-C" function longint tb_vectors(int pipe);
  import "DPI-C" function void tb_summary(int extra_failures);

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  ex_req_t int_req;
  ex_req_t fma_req;
  ex_req_t sfu_req;
  logic sfu_ready;
  wb_t int_wb;
  wb_t fma_wb;
  wb_t sfu_wb;
  slot_vec_t busy_slots;

  gsc_exec dut (
      .clk,
      .rst_ni,
      .int_i       (int_req),
      .fma_i       (fma_req),
      .sfu_i       (sfu_req),
      .sfu_ready_o (sfu_ready),
      .int_wb_o    (int_wb),
      .fma_wb_o    (fma_wb),
      .sfu_wb_o    (sfu_wb),
      .busy_slots_o(busy_slots)
  );

  always #5 clk = ~clk;

  function automatic ex_req_t build_request(int pipe, longint cycle, int idle);
    ex_req_t request;
    int fields;
    fields = tb_generate(pipe, cycle, idle);
    request.valid = fields[0];
    request.wr_rd = fields[1];
    request.op = op_e'(fields[8:2]);
    request.slot = fields[13:9];
    request.rd = fields[19:14];
    request.mask = fields[27:20];
    request.cta = fields[31:28];
    for (int lane = 0; lane < Lanes; lane++) begin
      request.a[lane] = tb_operand(pipe, lane, 0);
      request.b[lane] = tb_operand(pipe, lane, 1);
      request.c[lane] = tb_operand(pipe, lane, 2);
    end
    return request;
  endfunction

  task automatic check_writeback(int pipe, longint cycle, wb_t wb);
    for (int lane = 0; lane < Lanes; lane++) begin
      tb_observe(pipe, lane, wb.data[lane]);
    end
    tb_check(pipe, cycle, int'(wb.valid), int'(wb.slot), int'(wb.cta), int'(wb.rd), int'(wb.mask),
             int'(wb.sb_clear));
  endtask

  // Slot presence: a request sent at cycle k shows in busy_slots from cycle
  // k + 1 through the cycle after its writeback slot, k + latency + 1
  localparam int unsigned SfuOccupancy = SfuLatency + Lanes / SfuLanes - 1;

  longint busy_until  [MaxSlots];
  longint busy_checks;
  longint busy_seen;

  function automatic longint pipe_occupancy(int pipe);
    case (pipe)
      PipeIntIndex: return longint'(IntLatency);
      PipeFmaIndex: return longint'(FmaLatency);
      default: return longint'(SfuOccupancy);
    endcase
  endfunction

  function automatic void record_sent(int pipe, longint cycle, ex_req_t request);
    longint last_cycle;
    if (!request.valid) return;
    last_cycle = cycle + pipe_occupancy(pipe) + 1;
    if (last_cycle > busy_until[request.slot]) busy_until[request.slot] = last_cycle;
  endfunction

  function automatic int check_busy(longint cycle);
    int mismatches;
    mismatches = 0;
    for (int slot = 0; slot < MaxSlots; slot++) begin
      logic expected;
      expected = (cycle <= busy_until[slot]);
      if (busy_slots[slot] !== expected) begin
        if (mismatches == 0) begin
          $display("cycle %0d: busy_slots[%0d] is %b, expected %b", cycle, slot, busy_slots[slot],
                   expected);
        end
        mismatches++;
      end
      if (expected) busy_seen++;
    end
    busy_checks++;
    return mismatches;
  endfunction

  longint target;
  longint sfu_target;

  function automatic logic more_traffic();
    return tb_vectors(PipeFmaIndex) < target || tb_vectors(PipeSfuIndex) < sfu_target ||
        tb_outstanding() != 0;
  endfunction

  longint seed;
  longint cycle;
  int errors;
  longint sfu_busy_cycles;
  longint reset_cycle;
  int resets;

  initial begin
    if (!$value$plusargs("vectors=%d", target)) target = 100000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sfu_vectors=%d", sfu_target)) sfu_target = 20000;
    if (!$value$plusargs("reset_cycle=%d", reset_cycle)) reset_cycle = 501;
    resets = 0;
    tb_seed(seed);
    int_req = '0;
    fma_req = '0;
    sfu_req = '0;
    errors = 0;
    sfu_busy_cycles = 0;
    cycle = 0;
    busy_checks = 0;
    busy_seen = 0;
    for (int slot = 0; slot < MaxSlots; slot++) busy_until[slot] = -1;

    repeat (ResetCycles) @(negedge clk);
    rst_ni = 1'b1;

    // Traffic until every pipe has checked its quota, then drain
    while (more_traffic()) begin
      @(negedge clk);
      cycle++;
      check_writeback(PipeIntIndex, cycle, int_wb);
      check_writeback(PipeFmaIndex, cycle, fma_wb);
      check_writeback(PipeSfuIndex, cycle, sfu_wb);
      if (check_busy(cycle) != 0) errors++;

      // Reset in mid-traffic drops everything in flight, and the cycle after
      // it carries new requests
      if (cycle == reset_cycle) begin
        rst_ni = 1'b0;
        resets++;
        tb_flush();
        for (int slot = 0; slot < MaxSlots; slot++) busy_until[slot] = -1;
      end else if (cycle == reset_cycle + longint'(ResetCycles)) begin
        rst_ni = 1'b1;
        if (!sfu_ready) errors++;
      end
      if (!rst_ni) begin
        int_req.valid = 1'b0;
        fma_req.valid = 1'b0;
        sfu_req.valid = 1'b0;
        continue;
      end
      int_req = build_request(PipeIntIndex, cycle, int'(tb_vectors(PipeFmaIndex) >= target));
      fma_req = build_request(PipeFmaIndex, cycle, int'(tb_vectors(PipeFmaIndex) >= target));
      record_sent(PipeIntIndex, cycle, int_req);
      record_sent(PipeFmaIndex, cycle, fma_req);
      if (sfu_ready) begin
        sfu_req = build_request(PipeSfuIndex, cycle, int'(tb_vectors(PipeSfuIndex) >= sfu_target));
        record_sent(PipeSfuIndex, cycle, sfu_req);
      end else begin
        sfu_req.valid = 1'b0;
        sfu_busy_cycles++;
      end
    end

    $finish;
  end

  // The result line comes last, and a failure ends the run with a non-zero status
  final begin
    // Every accepted SFU instruction holds ready low for three cycles
    if (sfu_busy_cycles == 0) errors++;
    if (resets == 0) errors++;
    // Presence must have been seen both set and clear
    if (busy_seen == 0 || busy_seen == busy_checks * MaxSlots) errors++;
    $display("SFU busy cycles %0d", sfu_busy_cycles);
    $display("busy slot samples %0d of %0d", busy_seen, busy_checks * MaxSlots);
    tb_summary(errors);
  end

endmodule
