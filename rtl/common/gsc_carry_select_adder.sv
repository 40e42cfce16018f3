// Carry-select adder of Blocks blocks, each summed for both carries and picked
// by the carry out of the block below. The block sums are shared by Carries
// results that differ only in their carry-in, so a second carry-in costs one
// select per block. The last block takes the bits that do not divide evenly.
module gsc_carry_select_adder #(
    parameter int unsigned Width   = 32,
    parameter int unsigned Blocks  = 4,
    parameter int unsigned Carries = 1
) (
    input  logic [  Width-1:0]            a_i,
    input  logic [  Width-1:0]            b_i,
    input  logic [Carries-1:0]            carry_i,
    output logic [Carries-1:0][Width-1:0] sum_o,
    output logic [Carries-1:0]            carry_o
);

  localparam int unsigned BlockBits = Width / Blocks;

  logic [Carries-1:0][Blocks:0] carry;

  for (genvar block = 0; block < Blocks; block++) begin : g_block
    localparam int unsigned Base = block * BlockBits;
    localparam int unsigned Bits = (block == Blocks - 1) ? Width - Base : BlockBits;

    logic [Bits:0] plain;
    logic [Bits:0] next;

    assign plain = {1'b0, a_i[Base+:Bits]} + {1'b0, b_i[Base+:Bits]};
    assign next  = {1'b0, a_i[Base+:Bits]} + {1'b0, b_i[Base+:Bits]} + (Bits + 1)'(1);

    // Block select per carry-in
    for (genvar pick = 0; pick < Carries; pick++) begin : g_pick
      assign sum_o[pick][Base+:Bits] = carry[pick][block] ? next[Bits-1:0] : plain[Bits-1:0];
      assign carry[pick][block+1] = carry[pick][block] ? next[Bits] : plain[Bits];
    end
  end

  // Carries in and out
  for (genvar pick = 0; pick < Carries; pick++) begin : g_carry
    assign carry[pick][0] = carry_i[pick];
    assign carry_o[pick]  = carry[pick][Blocks];
  end

`ifndef SYNTHESIS
  // Sum check against a plain add
  always_comb begin
    for (int pick = 0; pick < Carries; pick++) begin
      logic [Width:0] expected;
      expected = {1'b0, a_i} + {1'b0, b_i} + (Width + 1)'(carry_i[pick]);
      assert final ($isunknown({a_i, b_i, carry_i}) || {carry_o[pick], sum_o[pick]} == expected)
      else $error("gsc_carry_select_adder: wrong sum for carry-in %0d", pick);
    end
  end
`endif

endmodule
