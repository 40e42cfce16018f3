// Global coalescer, one 128-byte line piece per cycle. Each cycle the held
// instruction gives up the lanes that share the line of its lowest remaining
// lane. A second stage builds the store data and byte strobes, and the highest
// lane wins a word that several lanes write.
module gsc_lsu_coalesce
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_ni,
    input  logic                        instr_valid_i,
    output logic                        instr_ready_o,
    input  global_instr_t               instr_i,
    output logic                        issue_o,
    output islot_t                      issue_islot_o,
    output logic                        issue_last_o,
    output logic                        piece_valid_o,
    input  logic                        piece_ready_i,
    output piece_t                      piece_o,
    output logic                        empty_o,
    output logic          [MaxCtas-1:0] cta_busy_o
);

  // Held instruction
  logic          held_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Byte offsets within a word are zero once the address check has passed
  global_instr_t held;
  /* verilator lint_on UNUSEDSIGNAL */
  gmask_t        remaining;
  lane_t         leader;
  line_t         leader_line;
  gmask_t        same_line;
  logic          split_valid;
  logic          split_ready;

  // Lanes on the leader's line
  always_comb begin
    leader = first_lane(remaining);
    leader_line = held.addr[leader][31:7];
    for (int lane = 0; lane < GroupLanes; lane++) begin
      same_line[lane] = remaining[lane] && held.addr[lane][31:7] == leader_line;
    end
  end

  // Issue handshake
  assign issue_o = held_valid && split_ready && remaining != '0;
  assign issue_islot_o = held.islot;
  assign issue_last_o = (remaining & ~same_line) == '0;
  assign instr_ready_o = !held_valid || (issue_o && issue_last_o);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid <= 1'b0;
      remaining  <= '0;
    end else if (instr_valid_i && instr_ready_o && instr_i.mask != '0) begin
      held_valid <= 1'b1;
      remaining  <= instr_i.mask;
    end else if (issue_o) begin
      remaining <= remaining & ~same_line;
      if (issue_last_o) held_valid <= 1'b0;
    end
  end

  // Held payload, not reset
  always_ff @(posedge clk) begin
    if (instr_valid_i && instr_ready_o) held <= instr_i;
  end

  // Split stage
  logic     [GroupLanes-1:0] split_lanes;
  line_t                     split_line;
  offsets_t                  split_offsets;
  glanes_t                   split_data;
  logic                      split_store;
  logic                      split_last;
  islot_t                    split_islot;
  cta_t                      split_cta;

  assign split_ready = !split_valid || piece_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) split_valid <= 1'b0;
    else if (split_ready) split_valid <= issue_o;
  end

  always_ff @(posedge clk) begin
    if (issue_o) begin
      split_lanes <= same_line;
      split_line  <= leader_line;
      split_store <= held.store;
      split_last  <= issue_last_o;
      split_islot <= held.islot;
      split_cta   <= held.cta;
      split_data  <= held.data;
      for (int lane = 0; lane < GroupLanes; lane++) begin
        split_offsets[lane] <= held.addr[lane][6:2];
      end
    end
  end

  // Piece data
  always_comb begin
    piece_o.store = split_store;
    piece_o.last = split_last;
    piece_o.islot = split_islot;
    piece_o.cta = split_cta;
    piece_o.line = split_line;
    piece_o.lanes = split_lanes;
    piece_o.offsets = split_offsets;
    piece_o.data = '0;
    piece_o.strb = '0;
    if (split_store) begin
      for (int lane = 0; lane < GroupLanes; lane++) begin
        if (split_lanes[lane]) begin
          piece_o.data[split_offsets[lane]*WordBits+:WordBits] = split_data[lane];
          piece_o.strb[split_offsets[lane]*4+:4] = 4'hf;
        end
      end
    end
  end

  assign piece_valid_o = split_valid;
  assign empty_o = !held_valid && !split_valid;

  // Busy CTAs
  always_comb begin
    cta_busy_o = '0;
    if (held_valid) cta_busy_o[held.cta] = 1'b1;
    if (split_valid) cta_busy_o[split_cta] = 1'b1;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) issue_o |-> same_line != '0)
  else $error("gsc_lsu_coalesce: empty piece");
  assert property (@(posedge clk) disable iff (!rst_ni)
      piece_valid_o && !piece_ready_i |=> piece_valid_o && $stable(
      piece_o
  ))
  else $error("gsc_lsu_coalesce: piece withdrawn");
  assert property (@(posedge clk) disable iff (!rst_ni) held_valid |-> remaining != '0)
  else $error("gsc_lsu_coalesce: held instruction with no lane");
`endif

endmodule
