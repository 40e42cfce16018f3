// Gang arbiter against its reference, from free ready, take and starvation
// inputs
module gsc_decode_gang_fv
  import gsc_pkg::*;
#(
    parameter int unsigned ChoiceBits = 256
) (
    input logic                  clk,
    input logic                  rst_ni,
    input logic [ChoiceBits-1:0] choice_i
);

  typedef struct packed {
    logic [MaxSlots-1:0]                four_ready;
    logic [1:0][MaxSlots-1:0]           pair_ready;
    logic [MaxSlices-1:0]               take;
    logic [MaxSlices-1:0]               starve;
    logic [MaxSlices-1:0][MaxSlots-1:0] gang_starve;
  } choice_t;

  choice_t choice;
  assign choice = choice_t'(choice_i[$bits(choice_t)-1:0]);

  // Both arbiters
  logic  [MaxSlices-1:0]               load;
  logic  [ MaxSlots-1:0]               four_load;
  logic  [          1:0][MaxSlots-1:0] pair_load;
  slot_t [MaxSlices-1:0]               slot;
  warp_t [MaxSlices-1:0]               leader;
  logic                                take_four;
  slot_t                               four_slot;
  slot_t [          1:0]               pair_slot;
  logic  [MaxSlices-1:0]               ref_load;
  logic  [ MaxSlots-1:0]               ref_four_load;
  logic  [          1:0][MaxSlots-1:0] ref_pair_load;
  slot_t [MaxSlices-1:0]               ref_slot;
  warp_t [MaxSlices-1:0]               ref_leader;

  gsc_decode_gang u_gang (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .four_ready_i (choice.four_ready),
      .pair_ready_i (choice.pair_ready),
      .can_take_i   (choice.take),
      .starve_i     (choice.starve),
      .gang_starve_i(choice.gang_starve),
      .load_o       (load),
      .four_load_o  (four_load),
      .pair_load_o  (pair_load),
      .slot_o       (slot),
      .leader_o     (leader),
      .take_four_o  (take_four),
      .four_slot_o  (four_slot),
      .pair_slot_o  (pair_slot)
  );

  gsc_decode_gang_ref u_ref (
      .clk          (clk),
      .rst_ni       (rst_ni),
      .four_ready_i (choice.four_ready),
      .pair_ready_i (choice.pair_ready),
      .can_take_i   (choice.take),
      .starve_i     (choice.starve),
      .gang_starve_i(choice.gang_starve),
      .load_o       (ref_load),
      .four_load_o  (ref_four_load),
      .pair_load_o  (ref_pair_load),
      .slot_o       (ref_slot),
      .leader_o     (ref_leader)
  );

  // The same loads, and the same slot and leader in every loaded slice
  logic same_loads;
  logic same_slots;
  logic same_candidates;

  always_comb begin
    same_loads = load == ref_load && four_load == ref_four_load && pair_load == ref_pair_load;
    same_slots = 1'b1;
    same_candidates = 1'b1;
    for (int s = 0; s < MaxSlices; s++) begin
      if (ref_load[s] && (slot[s] != ref_slot[s] || leader[s] != ref_leader[s])) same_slots = 1'b0;
      if (ref_load[s] && slot[s] != (take_four ? four_slot : pair_slot[s/2])) same_candidates = 1'b0;
    end
  end

`ifdef FORMAL
  logic init = 1'b1;

  always_ff @(posedge clk) init <= 1'b0;

  always_comb begin
    assume (rst_ni == !init);
    if (rst_ni) begin
      assert (same_loads);
      assert (same_slots);
      assert (same_candidates);
    end
  end
`else
  assert property (@(posedge clk) disable iff (!rst_ni) same_loads)
  else $error("gsc_decode_gang_fv: loads differ from the reference");
  assert property (@(posedge clk) disable iff (!rst_ni) same_slots)
  else $error("gsc_decode_gang_fv: slot or leader differs from the reference");
  assert property (@(posedge clk) disable iff (!rst_ni) same_candidates)
  else $error("gsc_decode_gang_fv: loaded slot is not the chosen candidate");
`endif

endmodule
