// SFU pipe, in which two lanes serve an eight-lane instruction in four passes.
// Lanes 0 and 1 enter in the cycle of the request and the other pairs follow
// from a hold register, one pair a cycle, while ready is low. Finished pairs
// shift into a collect register, so the writeback comes straight from flops.
module gsc_exec_sfu (
    input  logic               clk,
    input  logic               rst_ni,
    input  gsc_pkg::ex_req_t   req_i,
    output logic               ready_o,
    output gsc_pkg::wb_t       wb_o,
    output gsc_pkg::slot_vec_t busy_slots_o
);

  import gsc_pkg::*;

  localparam int unsigned Passes = Lanes / SfuLanes;
  localparam int unsigned CollectPairs = Passes - 1;
  localparam int unsigned HoldPairs = Passes - 1;

  typedef logic [$clog2(Passes)-1:0] pass_t;
  typedef logic [SfuLanes-1:0][WordBits-1:0] pair_t;

  logic  accept;
  logic  busy_q;
  pass_t pass_q;
  op_e   op_q;

  assign ready_o = !busy_q;
  assign accept  = req_i.valid && ready_o;

  // Pass sequencing
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      pass_q <= '0;
    end else if (accept) begin
      busy_q <= 1'b1;
      pass_q <= pass_t'(1);
    end else if (busy_q) begin
      busy_q <= (pass_q != pass_t'(Passes - 1));
      pass_q <= pass_q + pass_t'(1);
    end
  end

  // Waiting pairs shift toward the lanes, so the lane operand is a two-way
  // choice and not a pick by pass number in the cycle of argument reduction
  pair_t [HoldPairs-1:0] hold_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      op_q <= req_i.op;
      for (int pair = 0; pair < HoldPairs; pair++) begin
        hold_q[pair] <= req_i.a[SfuLanes*(pair+1)+:SfuLanes];
      end
    end else if (busy_q) begin
      for (int pair = 0; pair < HoldPairs - 1; pair++) begin
        hold_q[pair] <= hold_q[pair+1];
      end
    end
  end

  op_e   pass_op;
  pair_t pass_operand;
  pair_t pass_result;

  // Lane operand select
  always_comb begin
    pass_op = busy_q ? op_q : req_i.op;
    pass_operand = busy_q ? hold_q[0] : req_i.a[SfuLanes-1:0];
  end

  // Lane pair
  for (genvar lane = 0; lane < SfuLanes; lane++) begin : g_lane
    gsc_sfu_lane u_lane (
        .clk,
        .op_i    (pass_op),
        .a_i     (pass_operand[lane]),
        .result_o(pass_result[lane])
    );
  end

  // Collect register
  pair_t [CollectPairs-1:0] collect_q;

  always_ff @(posedge clk) begin
    collect_q[CollectPairs-1] <= pass_result;
    for (int pair = 0; pair < CollectPairs - 1; pair++) begin
      collect_q[pair] <= collect_q[pair+1];
    end
  end

  // Writeback tags
  ex_req_t tag_req;

  always_comb begin
    tag_req = req_i;
    tag_req.valid = accept;
  end

  gsc_exec_tag #(
      .Depth(SfuLatency + Passes - 1)
  ) u_tag (
      .clk,
      .rst_ni,
      .req_i (tag_req),
      .data_i({pass_result, collect_q}),
      .wb_o,
      .busy_slots_o
  );

endmodule
