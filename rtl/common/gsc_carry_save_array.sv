// Carry-save reduction of Rows rows to a sum and a carry row, modulo 2^Bits.
// Every 3:2 adder takes the three oldest rows not yet reduced and appends its
// two outputs, so the rows pass through the array in order and the depth grows
// with the logarithm of Rows. The carry out of the top bit is dropped.
module gsc_carry_save_array #(
    parameter int unsigned Rows = 3,
    parameter int unsigned Bits = 32
) (
    input  logic [Rows-1:0][Bits-1:0] rows_i,
    output logic [Bits-1:0]           sum_o,
    output logic [Bits-1:0]           carry_o
);

  localparam int unsigned TreeRows = 3 * Rows - 4;

  typedef logic [Bits-1:0] row_t;

  if (Rows < 3) begin : g_rows_check
    $error("gsc_carry_save_array: Rows must be at least 3");
  end

  // Each adder row reads only earlier rows of the array, which the simulator
  // cannot see when it orders the array as one signal
  /* verilator lint_off UNOPTFLAT */
  row_t tree[TreeRows];
  /* verilator lint_on UNOPTFLAT */

  // Input rows
  for (genvar row = 0; row < Rows; row++) begin : g_row
    assign tree[row] = rows_i[row];
  end

  // Carry-save reduction
  for (genvar adder = 0; adder < Rows - 2; adder++) begin : g_csa
    row_t in_a;
    row_t in_b;
    row_t in_c;
    assign in_a = tree[3*adder];
    assign in_b = tree[3*adder+1];
    assign in_c = tree[3*adder+2];
    assign tree[Rows+2*adder] = in_a ^ in_b ^ in_c;
    assign tree[Rows+2*adder+1] = ((in_a & in_b) | (in_a & in_c) | (in_b & in_c)) << 1;
  end

  assign sum_o   = tree[TreeRows-2];
  assign carry_o = tree[TreeRows-1];

`ifndef SYNTHESIS
  // Reduction check against the sum of the rows
  always_comb begin
    row_t expected;
    expected = '0;
    for (int row = 0; row < Rows; row++) begin
      expected += rows_i[row];
    end
    assert final ($isunknown(rows_i) || row_t'(sum_o + carry_o) == expected)
    else $error("gsc_carry_save_array: rows reduce to a wrong sum");
  end
`endif

endmodule
