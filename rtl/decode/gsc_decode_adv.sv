// Advance events, one per pair
module gsc_decode_adv (
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset as their disable condition
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Pairs written this cycle
    input logic           [1:0] write_valid_i,
    input gsc_pkg::warp_t [1:0] write_warp_i,
    input gsc_pkg::pc_t   [1:0] write_next_pc_i,
    input logic           [1:0] write_ctrl_i,
    input logic           [1:0] write_park_i,

    // Warps killed or placed
    input gsc_pkg::warp_vec_t clear_i,

    input  gsc_pkg::split_t     [gsc_pkg::MaxWarps-1:0] split_i,
    output gsc_pkg::fetch_adv_t                         adv_o,
    output gsc_pkg::warp_vec_t                          pending_o,
    output gsc_pkg::warp_vec_t                          pending_next_o
);

  import gsc_pkg::*;

  warp_vec_t queued_q;
  warp_vec_t queued_d;
  warp_vec_t pending_q;
  warp_vec_t pending_d;
  pc_t next_pc_q[MaxWarps];
  logic ctrl_q[MaxWarps];
  logic park_q[MaxWarps];

  warp_vec_t grant;
  logic dropped;
  warp_t warp;
  split_t grant_split;
  pc_t grant_next_pc;
  logic grant_ctrl;
  logic grant_park;

  gsc_rr_arb #(
      .N(MaxWarps)
  ) u_arb (
      .clk      (clk),
      .rst_ni   (rst_ni),
      .req_i    (queued_q),
      .advance_i(1'b1),
      .gnt_o    (grant),
      /* verilator lint_off PINCONNECTEMPTY */
      .valid_o  ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // AND-OR payload on the grant
  always_comb begin
    warp = '0;
    grant_split = '0;
    grant_next_pc = '0;
    grant_ctrl = 1'b0;
    grant_park = 1'b0;
    for (int w = 0; w < MaxWarps; w++) begin
      if (grant[w]) begin
        warp = warp | warp_t'(w);
        grant_split = grant_split | split_i[w];
        grant_next_pc = grant_next_pc | next_pc_q[w];
        grant_ctrl = grant_ctrl | ctrl_q[w];
        grant_park = grant_park | park_q[w];
      end
    end
  end

  // An advance that its resolution overtook can still wait here after its
  // warp has ended. A placement or kill drops it, also in the cycle of its
  // grant, or it would move the new warp's context PC. We mask the grant
  // rather than the requests, to keep the placement off the arbiter's chain.
  assign dropped = (grant & clear_i) != '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      adv_o <= '0;
    end else begin
      adv_o <= '0;
      if (queued_q != '0 && !dropped) begin
        adv_o.valid <= 1'b1;
        adv_o.warp <= warp;
        adv_o.split <= grant_split;
        adv_o.next_pc <= grant_next_pc;
        adv_o.ctrl <= grant_ctrl;
        adv_o.park <= grant_park;
      end
    end
  end

  always_comb begin
    queued_d  = queued_q & ~grant;
    pending_d = pending_q;
    if (adv_o.valid) pending_d[adv_o.warp] = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      if (write_valid_i[lane]) begin
        queued_d[write_warp_i[lane]]  = 1'b1;
        pending_d[write_warp_i[lane]] = 1'b1;
      end
    end
    queued_d  = queued_d & ~clear_i;
    pending_d = pending_d & ~clear_i;
  end

  assign pending_o = pending_q;
  assign pending_next_o = pending_d;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q  <= '0;
      pending_q <= '0;
    end else begin
      queued_q  <= queued_d;
      pending_q <= pending_d;
    end
  end

  // Advance payload without reset
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (write_valid_i[lane]) begin
        next_pc_q[write_warp_i[lane]] <= write_next_pc_i[lane];
        ctrl_q[write_warp_i[lane]] <= write_ctrl_i[lane];
        park_q[write_warp_i[lane]] <= write_park_i[lane];
      end
    end
  end

  // Checks
`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) adv_o.valid && adv_o.park |-> !adv_o.ctrl)
  else $error("gsc_decode_adv: park advance marked as a control stop");
  assert property (@(posedge clk) disable iff (!rst_ni) adv_o.valid |-> pending_q[adv_o.warp])
  else $error("gsc_decode_adv: advance of a warp with no pair of its own");
`endif

endmodule
