// Write table: held and outstanding line writes in entry order
//
// Store pieces enter in LSU order with the set of older reads of their line
// that have not returned data. The head's data is read once that set is
// empty, and it is sent a cycle later while the next head is read. Entries
// complete in order on their write responses, since every write uses one AXI
// ID. A write of a killed CTA is dropped until its handshake.
module gsc_lsu_write
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    localparam int unsigned WriteEntries = 1 << $clog2(Cfg.max_writes + 16),
    localparam type wmask_t = logic [WriteEntries-1:0],
    localparam type mmask_t = logic [MshrCount-1:0]
) (
    input  logic                       clk,
    input  logic                       rst_ni,
    input  logic                       enqueue_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Every piece in the table is a store
    input  piece_t                     piece_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  mmask_t                     read_wait_i,
    output logic                       full_o,
    input  line_t                      lookup_line_i,
    output wmask_t                     line_writes_o,
    output wmask_t                     done_now_o,
    input  mmask_t                     fill_done_i,
    output logic                       write_req_valid_o,
    input  logic                       write_req_ready_i,
    output write_req_t                 write_req_o,
    input  logic                       b_valid_i,
    input  logic         [        1:0] b_resp_i,
    output logic                       b_ready_o,
    output store_done_t                store_done_o,
    input  logic         [MaxCtas-1:0] killed_i,
    output wdata_check_t               wdata_check_o,
    output logic                       empty_o
);

  localparam int unsigned WriteBits = $clog2(WriteEntries);
  localparam int unsigned WriteWords = (LineBits + LineStrbBits) / WordBits;
  localparam int unsigned WriteWordBits = $clog2(WriteWords);

  typedef logic [WriteBits-1:0] wentry_t;

  // Entries
  logic    [WriteEntries-1:0]      write_valid;
  line_t   [WriteEntries-1:0]      write_line;
  islot_t  [WriteEntries-1:0]      write_islot;
  cta_t    [WriteEntries-1:0]      write_cta;
  lane_t   [WriteEntries-1:0]      write_lane;
  logic    [WriteEntries-1:0][4:0] write_offset;
  logic    [WriteEntries-1:0]      write_issued;
  logic    [WriteEntries-1:0]      write_skipped;
  mmask_t  [WriteEntries-1:0]      write_read_wait;
  wmask_t                          write_clear;
  wentry_t                         write_alloc_ptr;
  wentry_t                         write_issue_ptr;
  wentry_t                         write_done_ptr;
  logic    [     WriteBits:0]      write_count;
  logic    [     WriteBits:0]      write_unissued;
  logic    [     WriteBits:0]      write_outstanding;
  logic                            write_complete;
  logic                            write_complete_skipped;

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
  //
  // The head's data is read in the cycle after the request port empties, so
  // the handshake (W ready from the bus) never reaches the read enable, the
  // pointers or the counts. The AXI master holds a write for at least four W
  // beats, and the next piece is read and checked within three cycles of the
  // handshake, so this costs no W beat. The head's flags (older reads all
  // returned, CTA killed) are registered a cycle ahead for both the current
  // and the next entry, so no cycle selects among the entries after deciding
  // to advance.
  logic                                              head_ready;
  logic                                              head_killed;
  logic                                              head_skip;
  logic                                              head_read;
  logic                                              head_advance;
  wentry_t                                           head_next;
  logic                                              head_clear_q;
  logic                                              head_killed_q;
  logic                                              send_valid;
  wentry_t                                           send_entry;
  cta_t                                              send_cta;
  logic                                              send_killed;
  logic                                              send_drop;
  logic                                              write_sent;
  logic    [LineBits+LineStrbBits-1:0]               write_rdata;
  logic    [           WriteWords-1:0][WordBits-1:0] write_wwords;
  logic    [           WriteWords-1:0][CodeBits-1:0] write_wcode;
  logic    [           WriteWords-1:0][CodeBits-1:0] write_rcode;
  logic                                              write_single;
  logic                                              write_double;
  logic                                              send_checked;
  logic                                              send_uncorrected;
  logic    [        WriteWordBits-1:0]               write_word;
  logic    [                      6:0]               write_syndrome;

  assign head_killed = write_unissued != '0 && head_killed_q;
  assign head_ready = write_unissued != '0 && head_clear_q;

  // Head skip or read
  assign head_skip = head_killed;
  assign head_read = head_ready && !head_killed && !send_valid &&
      write_outstanding < (WriteBits + 1)'(Cfg.max_writes);
  assign head_advance = head_skip || head_read;
  assign head_next = head_advance ? next_entry(write_issue_ptr) : write_issue_ptr;

  // The flags lag the entry by a cycle. A read set only shrinks and a kill
  // only holds, so a late flag delays a write but never sends one early. An
  // entry written in this cycle reads as not ready, since its flags are not
  // in the table yet, and a killed write missed here is dropped on the
  // request port, where the kill is checked live.
  logic head_clear_now;
  logic head_clear_after;
  logic head_killed_now;
  logic head_killed_after;

  assign head_clear_now = write_clear[write_issue_ptr];
  assign head_clear_after = write_clear[next_entry(write_issue_ptr)];
  assign head_killed_now = killed_i[write_cta[write_issue_ptr]];
  assign head_killed_after = killed_i[write_cta[next_entry(write_issue_ptr)]];

  // Both outcomes are formed first, and the late advance only selects
  logic enqueue_now;
  logic enqueue_after;

  assign enqueue_now   = enqueue_i && write_alloc_ptr == write_issue_ptr;
  assign enqueue_after = enqueue_i && write_alloc_ptr == next_entry(write_issue_ptr);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      head_clear_q  <= 1'b0;
      head_killed_q <= 1'b0;
    end else if (head_advance) begin
      head_clear_q  <= head_clear_after && !enqueue_after;
      head_killed_q <= head_killed_after && !enqueue_after;
    end else begin
      head_clear_q  <= head_clear_now && !enqueue_now;
      head_killed_q <= head_killed_now && !enqueue_now;
    end
  end

  // A piece spends its first cycle on the request port in its check, whose
  // result is registered before the piece is offered, so the decoders stay
  // off the handshake. A piece with an uncorrectable word is then dropped
  // like a killed one and never reaches AW. The AXI master takes the next
  // write only every fourth cycle, so the check cycle costs no W beat.
  assign send_killed = killed_i[send_cta];
  assign send_drop = send_valid && (send_killed || (send_checked && send_uncorrected));
  assign write_req_valid_o = send_valid && send_checked && !send_killed && !send_uncorrected;
  assign write_sent = write_req_valid_o && write_req_ready_i;
  assign write_req_o = '{
          line: write_line[send_entry],
          data: write_rdata[LineBits-1:0],
          strb: write_rdata[LineBits+:LineStrbBits]
      };

  // Write data, bytes then strobes in 36 codewords
  assign write_wwords = {piece_i.strb, piece_i.data};

  gsc_lsu_ecc_enc #(
      .Words(WriteWords)
  ) u_write_enc (
      .data_i(write_wwords),
      .code_o(write_wcode)
  );

  gsc_ram_1r1w #(
      .Depth(WriteEntries),
      .Width(WriteWords * CodeBits)
  ) u_write_data (
      .clk    (clk),
      .re_i   (head_read),
      .raddr_i(write_issue_ptr),
      .rdata_o(write_rcode),
      .we_i   (enqueue_i),
      .waddr_i(write_alloc_ptr),
      .wdata_i(write_wcode)
  );

  gsc_lsu_ecc_dec #(
      .Words(WriteWords)
  ) u_write_dec (
      .code_i    (write_rcode),
      .data_o    (write_rdata),
      .single_o  (write_single),
      .double_o  (write_double),
      .word_o    (write_word),
      .syndrome_o(write_syndrome)
  );

  // Check result and event
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      send_checked <= 1'b0;
    end else if (head_read) begin
      send_checked <= 1'b0;
    end else if (send_valid) begin
      send_checked <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (send_valid && !send_checked) send_uncorrected <= write_double;
  end

  // Write data record
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      wdata_check_o <= '0;
    end else begin
      wdata_check_o <= '0;
      if (send_valid && !send_checked && !send_killed && (write_single || write_double)) begin
        wdata_check_o.valid <= 1'b1;
        wdata_check_o.uncorrected <= write_double;
        wdata_check_o.islot <= write_islot[send_entry];
        wdata_check_o.cta <= send_cta;
        wdata_check_o.syndrome <= write_syndrome;
        wdata_check_o.location <= addr_t'({write_word, send_entry});
      end
    end
  end

  // Request port
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid <= 1'b0;
      send_entry <= '0;
      send_cta   <= '0;
    end else begin
      if (head_read) begin
        send_valid <= 1'b1;
        send_entry <= write_issue_ptr;
        send_cta   <= write_cta[write_issue_ptr];
      end else if (write_sent || send_drop) begin
        send_valid <= 1'b0;
      end
    end
  end

  // Completion in table order
  //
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

  // Store completion
  always_comb begin
    store_done_o = '0;
    store_done_o.valid = write_complete;
    store_done_o.islot = write_islot[write_done_ptr];
    store_done_o.addr = {write_line[write_done_ptr], write_offset[write_done_ptr], 2'b00};
    store_done_o.lane = write_lane[write_done_ptr];
    store_done_o.resp = write_complete_skipped ? AxiOkay : b_head;
  end

  // The head decision arrives late from the AXI handshake, so the count's
  // neighbours are formed from the register and the decision only selects
  logic [WriteBits:0] unissued_up;
  logic [WriteBits:0] unissued_down;

  assign unissued_up   = write_unissued + 1'b1;
  assign unissued_down = write_unissued - 1'b1;

  // Table state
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
      write_clear <= '0;
      for (int entry = 0; entry < WriteEntries; entry++) write_read_wait[entry] <= '0;
    end else begin
      for (int entry = 0; entry < WriteEntries; entry++) begin
        write_read_wait[entry] <= write_read_wait[entry] & ~fill_done_i;
        write_clear[entry] <= (write_read_wait[entry] & ~fill_done_i) == '0;
      end

      if (write_complete) begin
        write_valid[write_done_ptr] <= 1'b0;
        write_done_ptr <= next_entry(write_done_ptr);
      end

      if (head_skip) begin
        write_issued[write_issue_ptr]  <= 1'b1;
        write_skipped[write_issue_ptr] <= 1'b1;
      end
      if (head_advance) write_issue_ptr <= head_next;
      if (write_sent || send_drop) begin
        write_issued[send_entry]  <= 1'b1;
        write_skipped[send_entry] <= send_drop;
      end

      if (enqueue_i) begin
        write_valid[write_alloc_ptr] <= 1'b1;
        write_issued[write_alloc_ptr] <= 1'b0;
        write_skipped[write_alloc_ptr] <= 1'b0;
        write_read_wait[write_alloc_ptr] <= read_wait_i & ~fill_done_i;
        write_clear[write_alloc_ptr] <= (read_wait_i & ~fill_done_i) == '0;
        write_alloc_ptr <= next_entry(write_alloc_ptr);
      end

      write_count <= write_count + (WriteBits + 1)'(enqueue_i) - (WriteBits + 1)'(write_complete);
      unique case ({
        enqueue_i, head_advance
      })
        2'b10:   write_unissued <= unissued_up;
        2'b01:   write_unissued <= unissued_down;
        default: write_unissued <= write_unissued;
      endcase
      write_outstanding <= write_outstanding + (WriteBits + 1)'(write_sent) -
          (WriteBits + 1)'(b_take);
    end
  end

  // Entry payload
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
  ) || send_killed)
  else $error("gsc_lsu_write: write request withdrawn");
  assert property (@(posedge clk) disable iff (!rst_ni) !(head_skip && head_read))
  else $error("gsc_lsu_write: head both read and dropped");
  assert property (@(posedge clk) disable iff (!rst_ni)
      head_read |-> write_read_wait[write_issue_ptr] == '0)
  else $error("gsc_lsu_write: write sent ahead of an older read of its line");
  assert property (@(posedge clk) disable iff (!rst_ni)
      send_valid |-> write_valid[send_entry] && !write_issued[send_entry])
  else $error("gsc_lsu_write: request port holds a closed entry");
  assert property (@(posedge clk) disable iff (!rst_ni)
      send_valid && !send_checked |-> !write_req_valid_o)
  else $error("gsc_lsu_write: piece offered before its check");
`endif

endmodule
