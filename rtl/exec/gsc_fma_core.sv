// Fused multiply-add datapath for one IEEE binary format, x * y + z with one rounding.
// We take the operands already unpacked, place the exact product and the aligned
// addend in one wide window, add, count leading zeros and round to nearest even.
// The window is wide enough that unnormalized mantissas (subnormals, converted
// integers) stay exact. Three register stages sit inside, and result_o is the
// combinational round-and-pack output that the caller registers as stage 4.
module gsc_fma_core #(
    parameter int unsigned ExpBits  = 8,
    parameter int unsigned MantBits = 24
) (
    input  logic                                             clk,
    input  logic        [                 2:0]               sign_i,
    input  logic        [                 2:0]               inf_i,
    input  logic        [                 2:0]               nan_i,
    input  logic        [                 2:0][ ExpBits-1:0] exp_i,
    input  logic        [                 2:0][MantBits-1:0] mant_i,
    input  logic        [                 1:0][MantBits-1:0] mult_i,
    input  logic signed [         ExpBits+4:0]               align_i,
    input  logic                                             prod_zero_i,
    input  logic                                             unit_y_i,
    output logic        [ExpBits+MantBits-1:0]               result_o
);

  localparam int M = MantBits;
  localparam int Bias = 2 ** (ExpBits - 1) - 1;
  localparam int ExpMax = 2 ** ExpBits - 1;
  localparam int Q = Bias + M - 1;
  localparam int ProdShift = M + 2;
  localparam int KMax = 2 * M + 1;
  localparam int KMin = -(M + 2);
  localparam int Window = 4 * M + 4;
  localparam int Pad = M + 1;
  localparam int NormBits = Window + 1 + Pad;
  localparam int Top = NormBits - 1;
  localparam int ExpWide = ExpBits + 5;
  localparam int ShiftBits = $clog2(NormBits + 1);
  localparam int LimitOffset = Top - 2 + Bias;
  localparam int ExpOffset = Top - 1 + Bias;
  localparam int ResultBits = ExpBits + MantBits;

  localparam logic [ResultBits-1:0] QuietNan = {
    1'b0, {ExpBits{1'b1}}, 1'b1, {(MantBits - 2) {1'b0}}
  };
  localparam logic [ResultBits-1:0] PosInf = {1'b0, {ExpBits{1'b1}}, {(MantBits - 1) {1'b0}}};

  typedef logic signed [ExpWide-1:0] sexp_t;
  typedef logic [Window:0] window_t;
  typedef logic [NormBits-1:0] norm_t;

  localparam int WideBits = Window + 2;

  typedef logic [WideBits-1:0] wide_t;

  // Stage 1 classify, multiply, align

  logic prod_sign;
  logic effective_sub;
  logic prod_inf;
  logic prod_zero;
  logic addend_zero;
  logic invalid;
  logic special_nan;
  logic special_inf;
  logic special_sign;

  assign prod_sign = sign_i[0] ^ sign_i[1];
  assign effective_sub = prod_sign ^ sign_i[2];
  assign prod_inf = inf_i[0] | inf_i[1];
  assign prod_zero = prod_zero_i;
  assign addend_zero = (mant_i[2] == '0);
  assign invalid = (inf_i[0] && mant_i[1] == '0) || (inf_i[1] && mant_i[0] == '0);
  assign special_nan = (|nan_i) || invalid || (prod_inf && inf_i[2] && (prod_sign != sign_i[2]));
  assign special_inf = prod_inf || inf_i[2];
  assign special_sign = prod_inf ? prod_sign : sign_i[2];

  sexp_t exp_x;
  sexp_t exp_y;
  sexp_t exp_z;
  sexp_t align;
  sexp_t product_exp;
  sexp_t addend_exp;
  logic addend_below;
  logic product_below;
  logic [ShiftBits-1:0] addend_shift;
  logic [M-1:0] addend_mant;

  assign exp_x = sexp_t'(exp_i[0]);
  assign exp_y = sexp_t'(exp_i[1]);
  assign exp_z = sexp_t'(exp_i[2]);

  // Addend placement

  // align_i is exp_x + exp_y - exp_z + KMax - Q, which the lane forms from the
  // raw exponents. We register only the shift amount and the mantissa and shift
  // in stage 2, because the range checks come too late to steer a 100-bit
  // select right after the operand ports.
  assign align = align_i;
  assign product_below = !prod_zero && !addend_zero && (align < 0);
  assign addend_below = !prod_zero && !addend_zero && (align > sexp_t'(KMax - KMin));

  always_comb begin
    if (prod_zero) begin
      addend_shift = ShiftBits'(KMax);
    end else if (align < 0) begin
      addend_shift = '0;
    end else begin
      addend_shift = align[ShiftBits-1:0];
    end
  end

  assign addend_mant = (!prod_zero && (align > sexp_t'(KMax - KMin))) ? '0 : mant_i[2];

  // The shift goes to stage 2 as two one-hot digits, so its shifter is two
  // levels of AND-OR and no select bit drives a whole level
  localparam int FineCount = 8;
  localparam int FineBits = $clog2(FineCount);
  localparam int CoarseCount = (KMax - KMin) / FineCount + 1;

  logic [  FineCount-1:0] fine_select;
  logic [CoarseCount-1:0] coarse_select;

  always_comb begin
    fine_select = '0;
    coarse_select = '0;
    fine_select[addend_shift[FineBits-1:0]] = 1'b1;
    for (int step = 0; step < CoarseCount; step++) begin
      coarse_select[step] = (addend_shift[ShiftBits-1:FineBits] == (ShiftBits - FineBits)'(step));
    end
  end

  // Window exponent candidates
  assign product_exp = exp_x + exp_y - sexp_t'(2 * Q + ProdShift);
  assign addend_exp  = exp_z - sexp_t'(Q + ProdShift);

  // Carry-save multiplier, no final add
  typedef logic [2*M-1:0] row_t;

  row_t [M-1:0] partial;
  row_t array_sum;
  row_t array_carry;
  row_t product_sum;
  row_t product_carry;

  // Partial product rows
  for (genvar row = 0; row < M; row++) begin : g_partial
    assign partial[row] = mult_i[1][row] ? (row_t'(mult_i[0]) << row) : '0;
  end

  gsc_carry_save_array #(
      .Rows(M),
      .Bits(2 * M)
  ) u_multiplier (
      .rows_i (partial),
      .sum_o  (array_sum),
      .carry_o(array_carry)
  );

  // The array reads the raw mantissas of mult_i. For a unit y (unit_y_i) we
  // take the product from the selected x after it, which keeps the operand
  // select out of the array's path.
  always_comb begin
    product_sum   = array_sum;
    product_carry = array_carry;
    if (unit_y_i) begin
      product_sum   = row_t'(mant_i[0]) << (M - 1);
      product_carry = '0;
    end
  end

  // Stage 1 register
  logic                    s1_prod_sign;
  logic                    s1_addend_sign;
  logic                    s1_sub;
  logic                    s1_special_nan;
  logic                    s1_special_inf;
  logic                    s1_special_sign;
  logic                    s1_addend_sticky;
  logic                    s1_product_below;
  logic                    s1_prod_zero;
  sexp_t                   s1_product_exp;
  sexp_t                   s1_addend_exp;
  logic  [  FineCount-1:0] s1_fine_select;
  logic  [CoarseCount-1:0] s1_coarse_select;
  logic  [          M-1:0] s1_addend_mant;
  row_t                    s1_product_sum;
  row_t                    s1_product_carry;

  always_ff @(posedge clk) begin
    s1_prod_sign     <= prod_sign;
    s1_addend_sign   <= sign_i[2];
    s1_sub           <= effective_sub;
    s1_special_nan   <= special_nan;
    s1_special_inf   <= special_inf;
    s1_special_sign  <= special_sign;
    s1_addend_sticky <= addend_below ^ effective_sub;
    s1_product_below <= product_below;
    s1_prod_zero     <= prod_zero;
    s1_product_exp   <= product_exp;
    s1_addend_exp    <= addend_exp;
    s1_fine_select   <= fine_select;
    s1_coarse_select <= coarse_select;
    s1_addend_mant   <= addend_mant;
    s1_product_sum   <= product_sum;
    s1_product_carry <= product_carry;
  end

  // Stage 2 window add

  localparam int LowBits = ProdShift + 1;
  localparam int MidBits = 2 * M + 1;
  localparam int HighBits = WideBits - LowBits - MidBits;
  localparam int MidBase = LowBits;
  localparam int HighBase = LowBits + MidBits;

  logic [Window-1:0] addend_field;
  logic [Window-1:0] addend_fine;
  logic [Window-1:0] addend_window;
  wide_t addend_term;

  // Addend shift
  assign addend_field = {1'b0, s1_addend_mant, {(Window - M - 1) {1'b0}}};

  always_comb begin
    addend_fine   = '0;
    addend_window = '0;
    for (int step = 0; step < FineCount; step++) begin
      addend_fine |= s1_fine_select[step] ? (addend_field >> step) : '0;
    end
    for (int step = 0; step < CoarseCount; step++) begin
      addend_window |= s1_coarse_select[step] ? (addend_fine >> (FineCount * step)) : '0;
    end
  end

  // An addend shifted out below the window is kept as one sticky bit under it.
  // That gives exact round and sticky bits for both signs of the sum, as long
  // as the round position is above it.
  assign addend_term = {s1_sub, addend_window ^ {Window{s1_sub}}, s1_addend_sticky};

  // Product carry-save row
  logic [2:0][MidBits-1:0] mid_rows;
  logic [MidBits-1:0] mid_sum;
  logic [MidBits-1:0] mid_carry;

  assign mid_rows[0] = MidBits'(s1_product_sum);
  assign mid_rows[1] = MidBits'(s1_product_carry);
  assign mid_rows[2] = addend_term[MidBase+:MidBits];

  gsc_carry_save_array #(
      .Rows(3),
      .Bits(MidBits)
  ) u_mid_row (
      .rows_i (mid_rows),
      .sum_o  (mid_sum),
      .carry_o(mid_carry)
  );

  // Carry-select adders

  // The middle adds in blocks formed for both carries. Synthesis sizes one
  // long sum to just meet its own estimate, which misses the clock once wired.
  localparam int Blocks = 4;

  logic                low_carry;
  logic [ LowBits-1:0] low_first;
  logic [ MidBits-1:0] mid_total;
  logic [ MidBits-1:0] mid_first;
  logic                carry_total;
  logic                carry_first;
  logic [HighBits-1:0] high_plain;
  logic [HighBits-1:0] high_next;

  // With the addend A inverted, T = P + ~A gives P - A as T + 1 and A - P as
  // ~T, so the first and the total sum differ only in the carry-in
  assign low_carry = s1_sub && (&addend_term[LowBits-1:0]);
  assign low_first = addend_term[LowBits-1:0] + LowBits'(s1_sub);

  gsc_carry_select_adder #(
      .Width  (MidBits),
      .Blocks (Blocks),
      .Carries(2)
  ) u_mid_add (
      .a_i    (mid_sum),
      .b_i    (mid_carry),
      .carry_i({low_carry, 1'b0}),
      .sum_o  ({mid_first, mid_total}),
      .carry_o({carry_first, carry_total})
  );

  // High part, plain and incremented
  assign high_plain = addend_term[HighBase+:HighBits];
  assign high_next  = high_plain + HighBits'(1);

  // The high part is picked in stage 3, where its carries arrive from flops
  localparam int HighWindowBits = HighBits - 1;
  localparam int LowWindowBits = HighBase;

  logic [LowWindowBits-1:0] first_low;
  logic [LowWindowBits-1:0] total_low;
  logic first_borrow;

  assign first_low = {mid_first, low_first};
  assign total_low = {mid_total, addend_term[LowBits-1:0]};
  assign first_borrow = carry_first ? high_next[HighBits-1] : high_plain[HighBits-1];

  // Product below the addend
  localparam int MantBase = Window - M - 1;

  logic [M-1:0] below_mant;
  window_t below_first;
  window_t below_second;

  // The addend sits at the top and the product only sets the sticky bit. We
  // form these results apart and pick them at the register, so the late range
  // check of stage 1 never gates the product rows.
  assign below_mant   = s1_addend_mant - M'(1);
  assign below_first  = {1'b0, s1_addend_mant, {MantBase{1'b0}}, 1'b1};
  assign below_second = {1'b0, below_mant, {MantBase{1'b1}}, 1'b1};

  // Window LSB exponent
  sexp_t base_exp;

  always_comb begin
    if (s1_prod_zero) begin
      base_exp = s1_addend_exp;
    end else if (s1_product_below) begin
      base_exp = s1_addend_exp - sexp_t'(KMax);
    end else begin
      base_exp = s1_product_exp;
    end
  end

  // Stage 2 register
  logic                       s2_negative;
  logic                       s2_prod_sign;
  logic                       s2_addend_sign;
  logic                       s2_zero_sign;
  logic                       s2_special_nan;
  logic                       s2_special_inf;
  logic                       s2_special_sign;
  sexp_t                      s2_shift_limit;
  sexp_t                      s2_clamp_count;
  sexp_t                      s2_top_exp;
  logic                       s2_first_carry;
  logic                       s2_second_carry;
  logic  [ LowWindowBits-1:0] s2_first_low;
  logic  [ LowWindowBits-1:0] s2_second_low;
  logic  [HighWindowBits-1:0] s2_first_plain;
  logic  [HighWindowBits-1:0] s2_first_next;
  logic  [HighWindowBits-1:0] s2_second_plain;
  logic  [HighWindowBits-1:0] s2_second_next;

  always_ff @(posedge clk) begin
    s2_negative     <= s1_product_below ? s1_sub : s1_sub && first_borrow;
    s2_prod_sign    <= s1_prod_sign;
    s2_addend_sign  <= s1_addend_sign;
    s2_zero_sign    <= s1_prod_sign && !s1_sub;
    s2_special_nan  <= s1_special_nan;
    s2_special_inf  <= s1_special_inf;
    s2_special_sign <= s1_special_sign;
    s2_shift_limit  <= base_exp + sexp_t'(LimitOffset);
    s2_clamp_count  <= base_exp + sexp_t'(LimitOffset - Pad);
    s2_top_exp      <= base_exp + sexp_t'(ExpOffset - Pad);
    s2_first_carry  <= carry_first;
    s2_second_carry <= carry_total;
    if (s1_product_below) begin
      s2_first_low    <= below_first[LowWindowBits-1:0];
      s2_second_low   <= below_second[LowWindowBits-1:0];
      s2_first_plain  <= below_first[Window:LowWindowBits];
      s2_first_next   <= below_first[Window:LowWindowBits];
      s2_second_plain <= below_second[Window:LowWindowBits];
      s2_second_next  <= below_second[Window:LowWindowBits];
    end else begin
      s2_first_low    <= first_low;
      s2_second_low   <= ~total_low;
      s2_first_plain  <= high_plain[HighWindowBits-1:0];
      s2_first_next   <= high_next[HighWindowBits-1:0];
      s2_second_plain <= ~high_plain[HighWindowBits-1:0];
      s2_second_next  <= ~high_next[HighWindowBits-1:0];
    end
  end

  // Stage 3 magnitude, count, exponent

  logic result_sign;
  window_t magnitude;
  logic [1:0][ShiftBits-1:0] leading_zeros;
  logic [1:0][ShiftBits-1:0] candidate_shift;
  sexp_t [1:0] candidate_exp;
  logic [ShiftBits-1:0] norm_shift;
  logic underflow;
  logic exact_zero;
  sexp_t result_exp;

  // Sum candidates
  window_t first_value;
  window_t second_value;

  assign first_value = {s2_first_carry ? s2_first_next : s2_first_plain, s2_first_low};
  assign second_value = {s2_second_carry ? s2_second_next : s2_second_plain, s2_second_low};

  assign result_sign = s2_negative ? s2_addend_sign : s2_prod_sign;
  assign magnitude = s2_negative ? second_value : first_value;
  assign exact_zero = !s2_negative && (first_value == '0);
  assign underflow = s2_shift_limit < 0;

  // Count per candidate
  gsc_leading_zeros #(
      .Width    (Window + 1),
      .CountBits(ShiftBits)
  ) u_first_zeros (
      .value_i(first_value),
      .count_o(leading_zeros[0])
  );

  gsc_leading_zeros #(
      .Width    (Window + 1),
      .CountBits(ShiftBits)
  ) u_second_zeros (
      .value_i(second_value),
      .count_o(leading_zeros[1])
  );

  // Clamp at smallest normal
  always_comb begin
    for (int pick = 0; pick < 2; pick++) begin
      if (sexp_t'(leading_zeros[pick]) > s2_clamp_count) begin
        candidate_shift[pick] = ShiftBits'(s2_shift_limit);
        candidate_exp[pick]   = sexp_t'(ExpOffset - LimitOffset);
      end else begin
        candidate_shift[pick] = leading_zeros[pick] + ShiftBits'(Pad);
        candidate_exp[pick]   = s2_top_exp - sexp_t'(leading_zeros[pick]);
      end
    end
  end

  // Borrow picks the candidate
  always_comb begin
    if (underflow || exact_zero) begin
      norm_shift = '0;
      result_exp = s2_top_exp + sexp_t'(Pad);
    end else begin
      norm_shift = candidate_shift[s2_negative];
      result_exp = candidate_exp[s2_negative];
    end
  end

  // Stage 3 register
  logic                    s3_sign;
  logic                    s3_zero;
  logic                    s3_zero_sign;
  logic                    s3_special_nan;
  logic                    s3_special_inf;
  logic                    s3_special_sign;
  sexp_t                   s3_exp;
  logic    [ShiftBits-1:0] s3_shift;
  window_t                 s3_magnitude;

  always_ff @(posedge clk) begin
    s3_sign         <= result_sign;
    s3_zero         <= exact_zero || underflow;
    s3_zero_sign    <= exact_zero ? s2_zero_sign : result_sign;
    s3_special_nan  <= s2_special_nan;
    s3_special_inf  <= s2_special_inf;
    s3_special_sign <= s2_special_sign;
    s3_exp          <= result_exp;
    s3_shift        <= norm_shift;
    s3_magnitude    <= magnitude;
  end

  // Stage 4 normalize, round, pack

  norm_t normalized;
  logic [M-1:0] mantissa;
  logic round_bit;
  logic sticky_bit;
  logic round_up;
  logic overflow;
  logic [ResultBits-2:0] packed_value;
  logic [ResultBits-2:0] rounded;

  assign normalized = norm_t'(s3_magnitude) << s3_shift;
  assign mantissa = normalized[Top-:M];
  assign round_bit = normalized[Top-M];
  assign sticky_bit = |normalized[Top-M-1:0];
  assign round_up = round_bit && (sticky_bit || mantissa[0]);
  assign overflow = s3_exp >= sexp_t'(ExpMax);

  // A clear hidden bit means a subnormal, and the carry of the rounding
  // increment moves into the exponent field by itself
  assign packed_value = {(mantissa[M-1] ? ExpBits'(s3_exp) : ExpBits'(0)), mantissa[M-2:0]};
  assign rounded = packed_value + (ResultBits - 1)'(round_up);

  // Result select
  always_comb begin
    if (s3_special_nan) begin
      result_o = QuietNan;
    end else if (s3_special_inf) begin
      result_o = PosInf | {s3_special_sign, {(ResultBits - 1) {1'b0}}};
    end else if (s3_zero) begin
      result_o = {s3_zero_sign, {(ResultBits - 1) {1'b0}}};
    end else if (overflow) begin
      result_o = PosInf | {s3_sign, {(ResultBits - 1) {1'b0}}};
    end else begin
      result_o = {s3_sign, rounded};
    end
  end

endmodule
