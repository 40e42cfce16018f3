// Decode of one fetched pair into the warp's two buffer entries. The pair is
// cut after a control instruction, a split-check load or an invalid word, and
// before the split's stop PC.
module gsc_decode_pair (
    /* verilator lint_off UNUSEDSIGNAL */
    // The warp, split and fill response go straight into the buffer
    input gsc_pkg::fetch_pkt_t packet_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // State of the fetched warp
    input logic                live_i,
    input logic                halted_i,
    input logic                lsplit_en_i,

    output logic          valid_o,
    output logic          write0_o,
    output logic          write1_o,
    output logic          fault_o,
    output gsc_pkg::dec_t dec0_o,
    output gsc_pkg::dec_t dec1_o,
    output gsc_pkg::pc_t  next_pc_o,
    output logic          ctrl_o,
    output logic          park_o
);

  import gsc_pkg::*;

  localparam pc_t InstrBytes = pc_t'(8);

  function automatic logic is_ctrl(op_e op);
    return op == OpBra || op == OpBar || op == OpExit;
  endfunction

  // A load-split member parks for the re-join in front of anything that can
  // fault or pass data between members, so it runs INT, FMA and SFU work only.
  function automatic logic is_rejoin(pipe_e pipe, logic invalid);
    return pipe == PipeMem || pipe == PipeCtrl || invalid;
  endfunction

  // Loads shared by two members
  function automatic logic shared_load(gmask_t mask);
    int unsigned members;
    members = 0;
    for (int m = 0; m < MaxSlices; m++) members += int'(mask[Lanes*m+:Lanes] != '0);
    return members >= 2;
  endfunction

  dec_t dec0;
  dec_t dec1;
  pc_t  pc1;
  logic stop0;
  logic stop1;
  logic check0;
  logic check1;

  gsc_decode_instr u_dec0 (
      .instr_i(packet_i.instr[0]),
      .dec_o  (dec0)
  );

  gsc_decode_instr u_dec1 (
      .instr_i(packet_i.instr[1]),
      .dec_o  (dec1)
  );

  assign pc1 = packet_i.pc + InstrBytes;
  assign stop0 = packet_i.stop_valid && packet_i.pc == packet_i.stop_pc;
  assign stop1 = packet_i.stop_valid && pc1 == packet_i.stop_pc;

  // Split-check load
  assign check0 = packet_i.width != GangOne && lsplit_en_i && shared_load(packet_i.mask) &&
      dec0.op == OpLdg;
  assign check1 = packet_i.width != GangOne && lsplit_en_i && shared_load(packet_i.mask) &&
      dec1.op == OpLdg;

  assign valid_o = packet_i.valid && live_i && (!halted_i || packet_i.width != GangOne);

  always_comb begin
    write0_o = 1'b0;
    write1_o = 1'b0;
    fault_o = 1'b0;
    dec0_o = dec0;
    dec1_o = dec1;
    dec0_o.lsplit = check0;
    dec1_o.lsplit = check1;
    next_pc_o = '0;
    ctrl_o = 1'b0;
    park_o = 1'b0;

    if (packet_i.lsplit && (packet_i.fault || is_rejoin(dec0.pipe, dec0.invalid))) begin
      next_pc_o = packet_i.pc;
      park_o = 1'b1;
    end else if (packet_i.fault) begin
      // The faulted entry waits at the head for its record, and fetch waits too.
      write0_o = 1'b1;
      fault_o = 1'b1;
      next_pc_o = packet_i.pc;
      ctrl_o = 1'b1;
    end else if (stop0) begin
      next_pc_o = packet_i.stop_pc;
    end else begin
      write0_o  = 1'b1;
      next_pc_o = pc1;
      if (is_ctrl(dec0.op) || dec0.invalid || check0) begin
        ctrl_o = 1'b1;
      end else if (packet_i.count == 2'd2 && !stop1) begin
        if (packet_i.lsplit && is_rejoin(dec1.pipe, dec1.invalid)) begin
          park_o = 1'b1;
        end else begin
          write1_o = 1'b1;
          next_pc_o = pc1 + InstrBytes;
          ctrl_o = is_ctrl(dec1.op) || dec1.invalid || check1;
        end
      end
    end
  end

endmodule
