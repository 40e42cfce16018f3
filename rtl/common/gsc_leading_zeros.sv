// Leading-zero count as a binary tree of CountBits levels, one select per
// level. We pad the value with a one below its LSB and zeros up to a power of
// two, so every node is full and a zero value counts Width.
module gsc_leading_zeros #(
    parameter int unsigned Width     = 24,
    parameter int unsigned CountBits = $clog2(Width + 1)
) (
    input  logic [    Width-1:0] value_i,
    output logic [CountBits-1:0] count_o
);

  localparam int unsigned Leaves = 2 ** CountBits;

  if (Leaves < Width + 1) begin : g_count_check
    $error("gsc_leading_zeros: CountBits cannot hold a count of Width");
  end

  // Count tree
  always_comb begin
    logic [Leaves-1:0] zero;
    logic [Leaves-1:0][CountBits-1:0] count;
    zero  = ~{value_i, 1'b1, {(Leaves - Width - 1) {1'b0}}};
    count = '0;
    for (int level = 0; level < CountBits; level++) begin
      for (int node = 0; node < (Leaves >> (level + 1)); node++) begin
        if (zero[2*node+1]) begin
          count[node] = count[2*node] | CountBits'(1 << level);
        end else begin
          count[node] = count[2*node+1];
        end
        zero[node] = zero[2*node+1] && zero[2*node];
      end
    end
    count_o = count[0];
  end

`ifndef SYNTHESIS
  // Count check against a bit scan
  always_comb begin
    int unsigned expected;
    expected = Width;
    for (int position = 0; position < Width; position++) begin
      if (value_i[position]) expected = Width - 1 - position;
    end
    assert final ($isunknown(value_i) || count_o == CountBits'(expected))
    else $error("gsc_leading_zeros: count %0d, expected %0d", count_o, expected);
  end
`endif

endmodule
