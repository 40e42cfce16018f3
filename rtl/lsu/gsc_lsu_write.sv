// Write table: held and outstanding line writes in entry order
//
// Store pieces enter in LSU order with the set of older reads of their line
// that have not returned data. The head is sent once that set is empty, and
// entries complete in order on their write responses, since every write uses
// one AXI ID. A write of a killed CTA is dropped until its handshake.
module gsc_lsu_write
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    localparam int unsigned WriteEntries = 1 << $clog2(Cfg.max_writes + 16),
    localparam type wmask_t = logic [WriteEntries-1:0],
    localparam type mmask_t = logic [MshrCount-1:0]
) (
    input  logic                      clk,
    input  logic                      rst_ni,
    input  logic                      enqueue_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every piece in the table is a store
    input  piece_t                    piece_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mmask_t                    read_wait_i,
    output logic                      full_o,
    input  line_t                     lookup_line_i,
    output wmask_t                    line_writes_o,
    output wmask_t                    done_now_o,
    input  mmask_t                    fill_done_i,
    output logic                      write_req_valid_o,
    input  logic                      write_req_ready_i,
    output write_req_t                write_req_o,
    input  logic                      b_valid_i,
    input  logic        [        1:0] b_resp_i,
    output logic                      b_ready_o,
    output store_done_t               store_done_o,
    input  logic        [MaxCtas-1:0] killed_i,
    output logic                      empty_o
);

  localparam int unsigned WriteBits = $clog2(WriteEntries);

  typedef logic [WriteBits-1:0] wentry_t;

  typedef enum logic [1:0] {
    WriteIdle,
    WriteLoad,
    WriteSend
  } write_state_e;

  // Entries
  logic         [WriteEntries-1:0]      write_valid;
  line_t        [WriteEntries-1:0]      write_line;
  islot_t       [WriteEntries-1:0]      write_islot;
  cta_t         [WriteEntries-1:0]      write_cta;
  lane_t        [WriteEntries-1:0]      write_lane;
  logic         [WriteEntries-1:0][4:0] write_offset;
  logic         [WriteEntries-1:0]      write_issued;
  logic         [WriteEntries-1:0]      write_skipped;
  mmask_t       [WriteEntries-1:0]      write_read_wait;
  wentry_t                              write_alloc_ptr;
  wentry_t                              write_issue_ptr;
  wentry_t                              write_done_ptr;
  logic         [     WriteBits:0]      write_count;
  logic         [     WriteBits:0]      write_unissued;
  logic         [     WriteBits:0]      write_outstanding;
  write_state_e                         write_state;
  logic                                 write_complete;

  function automatic wentry_t next_entry(wentry_t entry);
    return (entry == wentry_t'(WriteEntries - 1)) ? '0 : entry + 1'b1;
  endfunction


  // Line lookup for the read ordering
  always_comb begin
    for (int entry = 0; entry < WriteEntries; entry++) begin
      line_writes_o[entry] = write_valid[entry] && write_line[entry] == lookup_line_i;
    end
    done_now_o = '0;
    if (write_complete) done_now_o[write_done_ptr] = 1'b1;
  end

  assign full_o  = write_count == (WriteBits + 1)'(WriteEntries);
  assign empty_o = write_count == '0;

  // Issue
  logic    write_head_ready;
  logic    write_skip;
  logic    write_killed;
  logic    write_start;
  logic    write_sent;
  logic    write_complete_skipped;
  logic [LineBits+LineStrbBits-1:0] write_rdata;

  // A write of a killed CTA is dropped up to the handshake with the AXI master
  assign write_killed = killed_i[write_cta[write_issue_ptr]];
  assign write_head_ready = write_unissued != '0 && write_read_wait[write_issue_ptr] == '0 &&
      write_state == WriteIdle;
  assign write_skip = (write_head_ready || write_state == WriteSend) && write_killed;
  assign write_start = write_head_ready && !write_killed &&
      write_outstanding < (WriteBits + 1)'(Cfg.max_writes);
  assign write_sent = write_state == WriteSend && !write_killed && write_req_ready_i;
  assign write_req_valid_o = write_state == WriteSend && !write_killed;
  assign write_req_o = '{
          line: write_line[write_issue_ptr],
          data: write_rdata[LineBits-1:0],
          strb: write_rdata[LineBits+:LineStrbBits]
      };

  gsc_ram_1r1w #(
      .Depth(WriteEntries),
      .Width(LineBits + LineStrbBits)
  ) u_write_data (
      .clk    (clk),
      .re_i   (write_start),
      .raddr_i(write_issue_ptr),
      .rdata_o(write_rdata),
      .we_i   (enqueue_i),
      .waddr_i(write_alloc_ptr),
      .wdata_i({piece_i.strb, piece_i.data})
  );

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_state <= WriteIdle;
    end else begin
      unique case (write_state)
        WriteIdle: if (write_start) write_state <= WriteLoad;
        WriteLoad: write_state <= WriteSend;
        default:   if (write_sent || write_skip) write_state <= WriteIdle;
      endcase
    end
  end

  // Completion, in table order
  // Responses wait in their own queue, so BREADY stays high while a dropped
  // entry ahead of them completes.
  localparam int unsigned ResponseDepth = Cfg.max_writes;

  logic       running;
  logic       b_take;
  logic       b_queue_ready;
  logic       b_pending;
  logic [1:0] b_head;
  logic       write_complete_sent;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) running <= 1'b0;
    else running <= 1'b1;
  end

  assign b_ready_o = running && b_queue_ready;
  assign b_take = b_valid_i && b_ready_o;

  /* verilator lint_off PINCONNECTEMPTY */
  gsc_fifo #(
      .T    (logic [1:0]),
      .Depth(ResponseDepth)
  ) u_responses (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(b_take),
      .push_ready_o(b_queue_ready),
      .push_data_i (b_resp_i),
      .pop_valid_o (b_pending),
      .pop_ready_i (write_complete_sent),
      .pop_data_o  (b_head),
      .count_o     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign write_complete_skipped = write_count != '0 && write_issued[write_done_ptr] &&
      write_skipped[write_done_ptr];
  assign write_complete_sent = write_count != '0 && write_issued[write_done_ptr] &&
      !write_skipped[write_done_ptr] && b_pending;
  assign write_complete = write_complete_skipped || write_complete_sent;

  always_comb begin
    store_done_o = '0;
    store_done_o.valid = write_complete;
    store_done_o.islot = write_islot[write_done_ptr];
    store_done_o.addr = {write_line[write_done_ptr], write_offset[write_done_ptr], 2'b00};
    store_done_o.lane = write_lane[write_done_ptr];
    store_done_o.resp = write_complete_skipped ? AxiOkay : b_head;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid <= '0;
      write_issued <= '0;
      write_skipped <= '0;
      write_alloc_ptr <= '0;
      write_issue_ptr <= '0;
      write_done_ptr <= '0;
      write_count <= '0;
      write_unissued <= '0;
      write_outstanding <= '0;
      for (int entry = 0; entry < WriteEntries; entry++) write_read_wait[entry] <= '0;
    end else begin
      for (int entry = 0; entry < WriteEntries; entry++) begin
        write_read_wait[entry] <= write_read_wait[entry] & ~fill_done_i;
      end

      if (write_complete) begin
        write_valid[write_done_ptr] <= 1'b0;
        write_done_ptr <= next_entry(write_done_ptr);
      end

      if (write_skip || write_sent) begin
        write_issued[write_issue_ptr] <= 1'b1;
        write_skipped[write_issue_ptr] <= write_skip;
        write_issue_ptr <= next_entry(write_issue_ptr);
      end

      if (enqueue_i) begin
        write_valid[write_alloc_ptr] <= 1'b1;
        write_issued[write_alloc_ptr] <= 1'b0;
        write_skipped[write_alloc_ptr] <= 1'b0;
        write_read_wait[write_alloc_ptr] <= read_wait_i & ~fill_done_i;
        write_alloc_ptr <= next_entry(write_alloc_ptr);
      end

      write_count <= write_count + (WriteBits + 1)'(enqueue_i) - (WriteBits + 1)'(write_complete);
      write_unissued <= write_unissued + (WriteBits + 1)'(enqueue_i) -
          (WriteBits + 1)'(write_skip || write_sent);
      write_outstanding <= write_outstanding + (WriteBits + 1)'(write_sent) -
          (WriteBits + 1)'(b_take);
    end
  end

  always_ff @(posedge clk) begin
    if (enqueue_i) begin
      write_line[write_alloc_ptr] <= piece_i.line;
      write_islot[write_alloc_ptr] <= piece_i.islot;
      write_cta[write_alloc_ptr] <= piece_i.cta;
      write_lane[write_alloc_ptr] <= first_lane(piece_i.lanes);
      write_offset[write_alloc_ptr] <= piece_i.offsets[first_lane(piece_i.lanes)];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) enqueue_i |-> !full_o)
  else $error("gsc_lsu_write: enqueue into a full table");
  assert property (@(posedge clk) disable iff (!rst_ni) b_valid_i && b_ready_o |->
      write_outstanding != '0)
  else $error("gsc_lsu_write: write response with no write outstanding");
  assert property (@(posedge clk) disable iff (!rst_ni)
      write_outstanding <= (WriteBits + 1)'(Cfg.max_writes))
  else $error("gsc_lsu_write: too many writes outstanding");
  assert property (@(posedge clk) disable iff (!rst_ni)
      write_req_valid_o && !write_req_ready_i |=> write_req_valid_o && $stable(
      write_req_o
  ) || write_killed)
  else $error("gsc_lsu_write: write request withdrawn");
`endif

endmodule
