// AXI4 master for MSHR line reads, instruction fills and line writes
//
// AR sends one request at a time from a register, fills first. Read data is
// always accepted and routed by ID, and write responses pass straight back to
// the write table. A stall counter per channel raises one AXI_STALL record
// when a handshake or an answer waits for the watchdog limit.
module gsc_lsu_axi
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    parameter type axi_req_t = gsc_pkg::axi_req_t,
    parameter type axi_rsp_t = gsc_pkg::axi_rsp_t
) (
    input  logic              clk,
    input  logic              rst_ni,
    input  logic              read_req_valid_i,
    output logic              read_req_ready_o,
    input  read_req_t         read_req_i,
    input  ifill_req_t        fill_req_i,
    output logic              fill_ready_o,
    output ifill_rsp_t        fill_rsp_o,
    output read_beat_t        read_beat_o,
    input  logic              write_req_valid_i,
    output logic              write_req_ready_o,
    input  write_req_t        write_req_i,
    output logic              b_valid_o,
    output logic       [ 1:0] b_resp_o,
    input  logic              b_ready_i,
    output axi_req_t          axi_req_o,
    input  axi_rsp_t          axi_rsp_i,
    input  logic       [15:0] watchdog_limit_i,
    output axi_stall_t        stall_err_o,
    output logic              idle_o
);

  localparam int unsigned FillIds = 4;
  localparam int unsigned ReadLimit = MshrCount + FillIds;
  localparam int unsigned CountBits = $clog2(ReadLimit + 1);
  localparam int unsigned WriteCountBits = $clog2(Cfg.max_writes + 1);
  localparam logic [2:0] BeatSize = 3'($clog2(AxiDataBits / 8));
  localparam logic [7:0] BurstLen = 8'(BeatsPerLine - 1);

  // Line burst
  function automatic axi_ax_t line_burst(axi_id_t id, line_t line);
    axi_ax_t request;
    request = '0;
    request.id = id;
    request.addr = {line, 7'd0};
    request.len = BurstLen;
    request.size = BeatSize;
    request.burst = AxiBurstIncr;
    return request;
  endfunction

  // Read address
  logic                    ar_valid;
  axi_ax_t                 ar;
  logic                    ar_free;
  logic                    ar_done;
  logic                    r_done;
  logic    [CountBits-1:0] reads_outstanding;

  // Nothing is taken from the fill port or the bus while in reset
  logic                    running;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) running <= 1'b0;
    else running <= 1'b1;
  end

  assign ar_free = !ar_valid;
  assign fill_ready_o = running && ar_free;
  assign read_req_ready_o = running && ar_free && !fill_req_i.valid;
  assign ar_done = ar_valid && axi_rsp_i.ar_ready;

  // Request register
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid <= 1'b0;
      ar <= '0;
    end else if (fill_req_i.valid && fill_ready_o) begin
      ar_valid <= 1'b1;
      ar <= line_burst(AxiFillIdBase | axi_id_t'(fill_req_i.id), fill_req_i.addr[31:7]);
    end else if (read_req_valid_i && read_req_ready_o) begin
      ar_valid <= 1'b1;
      ar <= line_burst(read_req_i.id, read_req_i.line);
    end else if (ar_done) begin
      ar_valid <= 1'b0;
    end
  end

  // Read data routing
  logic       [FillIds-1:0][1:0] fill_beat;
  logic                          fill_data;
  ifill_rsp_t                    fill_beat_in;

  assign fill_data = axi_rsp_i.r.id[AxiIdBits-1];
  assign r_done = running && axi_rsp_i.r_valid && axi_rsp_i.r.last;

  always_comb begin
    fill_beat_in = '0;
    fill_beat_in.valid = running && axi_rsp_i.r_valid && fill_data;
    fill_beat_in.id = axi_rsp_i.r.id[1:0];
    fill_beat_in.data = axi_rsp_i.r.data;
    fill_beat_in.beat = fill_beat[axi_rsp_i.r.id[1:0]];
    fill_beat_in.last = axi_rsp_i.r.last;
    fill_beat_in.resp = axi_rsp_i.r.resp;
    read_beat_o = '0;
    read_beat_o.valid = running && axi_rsp_i.r_valid && !fill_data;
    read_beat_o.id = mshr_t'(axi_rsp_i.r.id);
    read_beat_o.data = axi_rsp_i.r.data;
    read_beat_o.resp = axi_rsp_i.r.resp;
    read_beat_o.last = axi_rsp_i.r.last;
  end

  // Beat and read counts
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_beat <= '0;
      reads_outstanding <= '0;
    end else begin
      if (fill_beat_in.valid) begin
        fill_beat[fill_beat_in.id] <= fill_beat_in.last ? 2'd0 : fill_beat[fill_beat_in.id] + 1'b1;
      end
      reads_outstanding <= reads_outstanding + CountBits'(ar_done) - CountBits'(r_done);
    end
  end

  // Fill data register
  logic       fill_valid_q;
  ifill_rsp_t fill_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) fill_valid_q <= 1'b0;
    else fill_valid_q <= fill_beat_in.valid;
  end

  always_ff @(posedge clk) begin
    if (fill_beat_in.valid) fill_q <= fill_beat_in;
  end

  always_comb begin
    fill_rsp_o = fill_q;
    fill_rsp_o.valid = fill_valid_q;
  end

  // Write address and data
  logic                            write_active;
  logic                            aw_pending;
  logic                            w_pending;
  logic       [               1:0] w_beat;
  write_req_t                      write;
  logic                            aw_done;
  logic                            w_done;
  logic                            write_finish;
  logic       [WriteCountBits-1:0] writes_outstanding;

  // The next write is taken in the cycle that the last beat leaves, so
  // back-to-back writes keep W busy in every cycle.
  assign aw_done = aw_pending && axi_rsp_i.aw_ready;
  assign w_done = w_pending && axi_rsp_i.w_ready;
  assign write_finish = (!aw_pending || aw_done) &&
      (!w_pending || (w_done && w_beat == 2'(BeatsPerLine - 1)));
  assign write_req_ready_o = !write_active || write_finish;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_active <= 1'b0;
      aw_pending <= 1'b0;
      w_pending <= 1'b0;
      w_beat <= '0;
      writes_outstanding <= '0;
    end else begin
      if (write_req_valid_i && write_req_ready_o) begin
        write_active <= 1'b1;
        aw_pending <= 1'b1;
        w_pending <= 1'b1;
        w_beat <= '0;
      end else begin
        if (aw_done) aw_pending <= 1'b0;
        if (w_done) begin
          w_beat <= w_beat + 1'b1;
          if (w_beat == 2'(BeatsPerLine - 1)) w_pending <= 1'b0;
        end
        if (write_finish) write_active <= 1'b0;
      end
      writes_outstanding <= writes_outstanding + WriteCountBits'(aw_done) -
          WriteCountBits'(axi_rsp_i.b_valid && b_ready_i);
    end
  end

  // Write payload, not reset
  //
  // It loads whenever a write can be taken, valid or not, which keeps the
  // request's valid off the enable of the wide payload.
  always_ff @(posedge clk) begin
    if (write_req_ready_o) write <= write_req_i;
  end

  // Write response
  assign b_valid_o = axi_rsp_i.b_valid;
  assign b_resp_o  = axi_rsp_i.b.resp;

  // Bus
  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready = running;
    axi_req_o.aw = line_burst(AxiWriteId, write.line);
    axi_req_o.aw_valid = aw_pending;
    axi_req_o.w.data = write.data[w_beat*AxiDataBits+:AxiDataBits];
    axi_req_o.w.strb = write.strb[w_beat*AxiStrbBits+:AxiStrbBits];
    axi_req_o.w.last = w_beat == 2'(BeatsPerLine - 1);
    axi_req_o.w_valid = w_pending;
    axi_req_o.b_ready = b_ready_i;
  end

  // Idle
  assign idle_o = !ar_valid && reads_outstanding == '0 && !write_active && writes_outstanding == '0;

  // Stall watchdog
  logic [AxiChannels-1:0] stalled;
  logic [AxiChannels-1:0][15:0] stall_count;
  logic [AxiChannels-1:0] at_limit_q;
  logic [AxiChannels-1:0] reported_q;
  logic [AxiChannels-1:0] report;
  logic [15:0] limit_less_one;
  addr_t [AxiChannels-1:0] stall_addr;

  always_comb begin
    stalled = '0;
    stalled[AxiChanAr] = ar_valid && !axi_rsp_i.ar_ready;
    stalled[AxiChanAw] = aw_pending && !axi_rsp_i.aw_ready;
    stalled[AxiChanW] = w_pending && !axi_rsp_i.w_ready;
    stalled[AxiChanR] = reads_outstanding != '0 && !(running && axi_rsp_i.r_valid);
    stalled[AxiChanB] = writes_outstanding != '0 && !(axi_rsp_i.b_valid && b_ready_i);

    stall_addr = '0;
    stall_addr[AxiChanAr] = ar.addr;
    stall_addr[AxiChanAw] = {write.line, 7'd0};
    stall_addr[AxiChanW] = {write.line, 7'd0};
  end

  // We compare the limit with the count before its increment, so at_limit_q
  // can be a flop. A limit of zero turns the check off.
  assign limit_less_one = watchdog_limit_i - 16'd1;
  assign report = at_limit_q & ~reported_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_count <= '0;
      at_limit_q  <= '0;
      reported_q  <= '0;
    end else begin
      for (int c = 0; c < AxiChannels; c++) begin
        if (!stalled[c]) stall_count[c] <= '0;
        else if (stall_count[c] != '1) stall_count[c] <= stall_count[c] + 16'd1;
        at_limit_q[c] <= watchdog_limit_i != '0 && stalled[c] && stall_count[c] >= limit_less_one;
      end
      reported_q <= (reported_q | report) & stalled;
    end
  end

  // The record takes the address of the cycle that reached the limit. It is
  // still the waiting request's because the channel has not moved.
  addr_t [AxiChannels-1:0] stall_addr_q;

  always_ff @(posedge clk) begin
    stall_addr_q <= stall_addr;
  end

  // Stall records
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_err_o <= '0;
    end else begin
      for (int c = 0; c < AxiChannels; c++) begin
        stall_err_o[c] <= '0;
        if (report[c]) begin
          stall_err_o[c].valid <= 1'b1;
          stall_err_o[c].irq <= 1'b1;
          stall_err_o[c].rec.cls <= ErrAxiStall;
          stall_err_o[c].rec.lane <= 5'(c);
          stall_err_o[c].rec.addr <= stall_addr_q[c];
        end
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ))
  else $error("gsc_lsu_axi: AR withdrawn");
  assert property (@(posedge clk) disable iff (!rst_ni)
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ))
  else $error("gsc_lsu_axi: AW withdrawn");
  assert property (@(posedge clk) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ))
  else $error("gsc_lsu_axi: W withdrawn");
  assert property (@(posedge clk) disable iff (!rst_ni) r_done |-> reads_outstanding != '0)
  else $error("gsc_lsu_axi: read data with no read outstanding");
  assert property (@(posedge clk) disable iff (!rst_ni) reads_outstanding <= CountBits'(ReadLimit))
  else $error("gsc_lsu_axi: too many reads outstanding");
  assert property (@(posedge clk) disable iff (!rst_ni)
      axi_rsp_i.b_valid && b_ready_i |-> writes_outstanding != '0)
  else $error("gsc_lsu_axi: write response with no write outstanding");
`endif

endmodule
