// Decode test of fetch-fault and invalid-op records: the named lane and the
// other fields, for lone warps and joined gangs whose low lanes have exited,
// sit in another split or belong to a halted member, and a fault held until
// its CTA's kill cycle
module tb_decode_fault;

  import gsc_pkg::*;

  localparam gsc_cfg_t Cfg = GscFullCfg;
  localparam int RecordWait = 20;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  `include "decode_dut.svh"

  // ---------------------------------------------------------------------------
  // Checks and stimulus
  // ---------------------------------------------------------------------------

  int passed = 0;
  int failed = 0;

  task automatic check(string what, bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  localparam pc_t Base = 32'h0000_6000;
  localparam cta_t Cta = 4'd9;
  localparam logic [63:0] Add = {1'b0, 7'(OpAdd), 6'd1, 6'd2, 6'd3, 6'd0, 32'd0};
  localparam logic [63:0] Bad = {1'b0, 7'h7f, 6'd0, 6'd0, 6'd0, 6'd0, 32'd0};

  fault_t records[$];

  always @(posedge clk) begin
    if (rst_ni && fault.valid) records.push_back(fault);
  end

  task automatic step(int n = 1);
    repeat (n) begin
      @(negedge clk);
      idle();
    end
  endtask

  function automatic warp_t wid(int slice, int slot);
    return warp_id(slice_t'(slice), slot_t'(slot));
  endfunction

  task automatic place(warp_t w, gang_e gang_width, cta_t cta = Cta);
    warp_init.valid = 1'b1;
    warp_init.warp = w;
    warp_init.cta = cta;
    warp_init.pc = Base;
    warp_init.live = 8'hff;
    warp_init.gang = gang_width;
    warp_init.policy.merge_en = 1'b1;
    step();
  endtask

  task automatic place_gang(warp_t leader, gang_e width);
    int members = (width == GangFour) ? 4 : (width == GangTwo) ? 2 : 1;
    for (int m = 0; m < members; m++) place(wid(int'(leader[6:5]) + m, int'(leader[4:0])), width);
  endtask

  // A pair whose first instruction faults: a failed fill or an invalid encoding
  task automatic send_fault(warp_t w, pc_t pc, gang_e width, gmask_t mask, bit fill_error);
    fetch = '0;
    fetch.valid = 1'b1;
    fetch.warp = w;
    fetch.pc = pc;
    fetch.count = 2'd2;
    fetch.instr[0] = fill_error ? Add : Bad;
    fetch.instr[1] = Add;
    fetch.mask = mask;
    fetch.width = width;
    if (fill_error) begin
      fetch.fault = 1'b1;
      fetch.resp  = AxiDecerr;
      fetch.count = 2'd1;
    end
    step();
  endtask

  task automatic halt_members(warp_t leader, smask_t members);
    lsu_fault.valid = 1'b1;
    lsu_fault.slot  = leader[4:0];
    lsu_fault.group = members;
    lsu_fault.cta   = Cta;
    step();
  endtask

  // Expected lane: member m's lane l is 8m + l, over members that have not halted
  function automatic int lowest_active(gmask_t mask, smask_t halted);
    for (int m = 0; m < MaxSlices; m++) begin
      for (int l = 0; l < Lanes; l++) begin
        if (!halted[m] && mask[m*Lanes+l]) return m * Lanes + l;
      end
    end
    return 0;
  endfunction

  function automatic smask_t group_of(warp_t leader, gang_e width);
    unique case (width)
      GangFour: return 4'hf;
      GangTwo:  return smask_t'(2'b11) << leader[6:5];
      default:  return smask_t'(1) << leader[6:5];
    endcase
  endfunction

  // One case: a group at its own slot faults at its buffer head, and exactly
  // one record follows, naming the leader and the group's lowest active lane
  task automatic run_case(string what, warp_t leader, gang_e width, gmask_t mask,
                          smask_t halted_members, bit fill_error, bit halt_after_fetch);
    pc_t pc = Base + pc_t'(16 * int'(leader[4:0]));
    err_class_e cls = fill_error ? ErrAxiFill : ErrInvalidOp;
    fault_t got;
    int lane;

    place_gang(leader, width);
    if (!halt_after_fetch && halted_members != '0) halt_members(leader, halted_members);
    records.delete();
    if (halt_after_fetch) begin
      // An instruction of the leader in the issue stage holds the fault
      // until the member has halted
      stage[leader[6:5]].valid = 1'b1;
      stage[leader[6:5]].slot  = leader[4:0];
      send_fault(leader, pc, width, mask, fill_error);
      halt_members(leader, halted_members);
      step(2);
      check({what, ": no record while the stage holds the leader"}, records.size() == 0);
      stage = '0;
    end else begin
      send_fault(leader, pc, width, mask, fill_error);
    end
    step(RecordWait);

    lane = lowest_active(mask, halted_members);
    check($sformatf("%s: one record (got %0d)", what, records.size()), records.size() == 1);
    if (records.size() == 0) return;
    got = records[0];
    check($sformatf("%s: lane %0d (got %0d)", what, lane, got.rec.lane),
          int'(got.rec.lane) == lane);
    check($sformatf("%s: class %0d (got %0d)", what, cls, got.rec.cls), got.rec.cls == cls);
    check($sformatf("%s: warp %0d (got %0d)", what, leader, got.rec.warp), got.rec.warp == leader);
    check({what, ": CTA slot"}, got.rec.cta == Cta && got.cta == Cta);
    check({what, ": response"}, got.rec.resp == (fill_error ? AxiDecerr : 2'b00));
    check({what, ": PC and address"}, got.rec.pc == pc && got.rec.addr == pc);
    check({what, ": syndrome"}, got.rec.syndrome == '0);
    check({what, ": slot"}, got.slot == leader[4:0]);
    check({what, ": group"}, got.group == group_of(leader, width));
  endtask

  // The issue stage holds an invalid-op fault of a lone warp until the cycle
  // in which the CTA unit kills its CTA, announced a cycle ahead as gsc_cta
  // does. The kill drops the warp's buffer, so no record may follow.
  localparam cta_t KillCta = 4'd11;

  task automatic kill_case(warp_t w);
    pc_t pc = Base + pc_t'(16 * int'(w[4:0]));

    place(w, GangOne, KillCta);
    records.delete();
    stage[w[6:5]].valid = 1'b1;
    stage[w[6:5]].slot  = w[4:0];
    send_fault(w, pc, GangOne, 32'h0000_00ff, 1'b0);
    step(2);
    check("kill cycle: no record while the stage holds the warp", records.size() == 0);

    kill_next.valid = 1'b1;
    kill_next.cta   = KillCta;
    step();
    stage = '0;
    kill.valid = 1'b1;
    kill.cta = KillCta;
    cta_dead[KillCta] = 1'b1;
    step(RecordWait);
    check($sformatf("kill cycle: no record for the killed CTA (got %0d)", records.size()),
          records.size() == 0);
  endtask

  initial begin
    decode_inputs_at_rest();
    stage = '0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
    step();

    for (int k = 0; k < 2; k++) begin
      automatic bit fill = (k == 0);
      automatic string name = fill ? "fill" : "invalid";
      automatic int base = 10 * k;

      // Lone warps: all lanes, lanes 0 to 2 exited, a split of lanes 5 and 7
      run_case({name, ", lone, all lanes"}, wid(1, base + 1), GangOne, 32'h0000_00ff, '0, fill, 0);
      run_case({name, ", lone, lanes 0 to 2 exited"}, wid(1, base + 2), GangOne, 32'h0000_00f8, '0,
               fill, 0);
      run_case({name, ", lone, split of lanes 5 and 7"}, wid(3, base + 3), GangOne, 32'h0000_00a0,
               '0, fill, 0);

      // Gangs of four: member 0 and lanes 0 to 2 of member 1 exited, a split
      // that holds member 2's lanes 4 and up and all of member 3
      run_case({name, ", gang of four, 11 lanes exited"}, wid(0, base + 4), GangFour, 32'hffff_f800,
               '0, fill, 0);
      run_case({name, ", gang of four, split from lane 20"}, wid(0, base + 5), GangFour,
               32'hfff0_0000, '0, fill, 0);

      // Gang of two in slices 2 and 3: member 0 lanes 0 to 5 exited
      run_case({name, ", gang of two in slices 2 and 3"}, wid(2, base + 6), GangTwo, 32'h0000_ffc0,
               '0, fill, 0);

      // A halted member's lanes still in the pair's mask
      run_case({name, ", gang of four, leader halted before the fetch"}, wid(0, base + 7), GangFour,
               32'hffff_fff0, 4'b0001, fill, 0);
      run_case({name, ", gang of four, leader halted after the fetch"}, wid(0, base + 8), GangFour,
               32'hffff_ff0f, 4'b0001, fill, 1);
    end

    kill_case(wid(2, 30));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "decode fault record test failed");
    $finish(0);
  end

endmodule
