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
    input  logic                                      clk,
    input  logic [                 2:0]               sign_i,
    input  logic [                 2:0]               inf_i,
    input  logic [                 2:0]               nan_i,
    input  logic [                 2:0][ ExpBits-1:0] exp_i,
    input  logic [                 2:0][MantBits-1:0] mant_i,
    input  logic [                 1:0][MantBits-1:0] mult_i,
    input  logic                                      unit_y_i,
    output logic [ExpBits+MantBits-1:0]               result_o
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
  localparam int Half = M / 2;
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

  function automatic logic [ShiftBits-1:0] count_leading_zeros(window_t value);
    logic [ShiftBits-1:0] count;
    logic found;
    count = ShiftBits'(Window + 1);
    found = 1'b0;
    for (int bit_index = Window; bit_index >= 0; bit_index--) begin
      if (value[bit_index] && !found) begin
        count = ShiftBits'(Window - bit_index);
        found = 1'b1;
      end
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Stage 1: classify, multiply halves, align the addend
  // ---------------------------------------------------------------------------

  logic prod_sign;
  logic prod_inf;
  logic prod_zero;
  logic addend_zero;
  logic invalid;
  logic special_nan;
  logic special_inf;
  logic special_sign;

  assign prod_sign = sign_i[0] ^ sign_i[1];
  assign prod_inf = inf_i[0] | inf_i[1];
  assign prod_zero = (mant_i[0] == '0) || (mant_i[1] == '0);
  assign addend_zero = (mant_i[2] == '0);
  assign invalid = (inf_i[0] && mant_i[1] == '0) || (inf_i[1] && mant_i[0] == '0);
  assign special_nan = (|nan_i) || invalid || (prod_inf && inf_i[2] && (prod_sign != sign_i[2]));
  assign special_inf = prod_inf || inf_i[2];
  assign special_sign = prod_inf ? prod_sign : sign_i[2];

  sexp_t exp_x;
  sexp_t exp_y;
  sexp_t exp_z;
  sexp_t offset;
  sexp_t base_exp;
  logic [ShiftBits-1:0] align_shift;
  logic addend_below;
  logic product_below;
  logic [Window-1:0] addend_window;

  assign exp_x  = sexp_t'(exp_i[0]);
  assign exp_y  = sexp_t'(exp_i[1]);
  assign exp_z  = sexp_t'(exp_i[2]);
  assign offset = exp_z - exp_x - exp_y + sexp_t'(Q);

  // Offset of the addend LSB above the product LSB decides the layout
  always_comb begin
    addend_below = 1'b0;
    product_below = 1'b0;
    align_shift = ShiftBits'(KMax);
    base_exp = exp_x + exp_y - sexp_t'(2 * Q + ProdShift);
    if (prod_zero) begin
      base_exp = exp_z - sexp_t'(Q + ProdShift);
    end else if (addend_zero) begin
      align_shift = ShiftBits'(KMax);
    end else if (offset > sexp_t'(KMax)) begin
      product_below = 1'b1;
      align_shift = '0;
      base_exp = exp_z - sexp_t'(Q + ProdShift + KMax);
    end else if (offset < sexp_t'(KMin)) begin
      addend_below = 1'b1;
    end else begin
      align_shift = ShiftBits'(sexp_t'(KMax) - offset);
    end
  end

  assign addend_window = addend_below ? '0 :
      ({1'b0, mant_i[2], {(Window - M - 1) {1'b0}}} >> align_shift);

  // The multiplier reads the raw mantissas in mult_i. When y is exactly
  // 2^(M-1) (unit_y_i) the product is taken from the selected x after the
  // multiplier, so the operand select does not sit in front of the array.
  // A product below the window is dropped here rather than in stage 2.
  logic [  M+Half-1:0] raw_low;
  logic [2*M-Half-1:0] raw_high;
  logic [  M+Half-1:0] partial_low;
  logic [2*M-Half-1:0] partial_high;

  assign raw_low = mult_i[0] * mult_i[1][Half-1:0];
  assign raw_high = mult_i[0] * mult_i[1][M-1:Half];
  always_comb begin
    partial_low  = raw_low;
    partial_high = raw_high;
    if (unit_y_i) begin
      partial_low  = '0;
      partial_high = (2 * M - Half)'(mant_i[0]) << (M - 1 - Half);
    end
    if (product_below) begin
      partial_low  = '0;
      partial_high = '0;
    end
  end

  logic                 s1_prod_sign;
  logic                 s1_addend_sign;
  logic                 s1_special_nan;
  logic                 s1_special_inf;
  logic                 s1_special_sign;
  logic                 s1_product_below;
  logic                 s1_addend_sticky;
  logic                 s1_product_sticky;
  sexp_t                s1_base_exp;
  logic  [  Window-1:0] s1_addend;
  logic  [  M+Half-1:0] s1_partial_low;
  logic  [2*M-Half-1:0] s1_partial_high;

  always_ff @(posedge clk) begin
    s1_prod_sign      <= prod_sign;
    s1_addend_sign    <= sign_i[2];
    s1_special_nan    <= special_nan;
    s1_special_inf    <= special_inf;
    s1_special_sign   <= special_sign;
    s1_product_below  <= product_below;
    s1_addend_sticky  <= addend_below && !addend_zero;
    s1_product_sticky <= product_below && !prod_zero;
    s1_base_exp       <= base_exp;
    s1_addend         <= addend_window;
    s1_partial_low    <= partial_low;
    s1_partial_high   <= partial_high;
  end

  // ---------------------------------------------------------------------------
  // Stage 2: add or subtract in the window
  // ---------------------------------------------------------------------------

  // The shifted-out part of the smaller operand is kept as one sticky bit
  // below the window, which gives exact round and sticky bits for both
  // signs of the sum as long as the round position is above it.
  // The two partial products enter the window sums as separate terms rather
  // than as one product, so each sum is a single carry-save tree with one
  // carry-propagate adder instead of a product adder followed by a window adder.
  window_t product_low;
  window_t product_high;
  window_t product_sticky;
  window_t addend_ext;
  window_t sum;
  logic [Window+1:0] product_minus_addend;
  window_t addend_minus_product;
  logic effective_sub;
  logic [Window+1:0] first;

  assign product_low = window_t'(s1_partial_low) << (ProdShift + 1);
  assign product_high = window_t'(s1_partial_high) << (ProdShift + 1 + Half);
  assign product_sticky = window_t'(s1_product_below && s1_product_sticky);
  assign addend_ext = {s1_addend, s1_addend_sticky};
  assign effective_sub = s1_prod_sign ^ s1_addend_sign;

  assign sum = product_low + product_high + product_sticky + addend_ext;
  assign product_minus_addend = {1'b0, product_low} + {1'b0, product_high} +
      {1'b0, product_sticky} - {1'b0, addend_ext};
  assign addend_minus_product = addend_ext - product_low - product_high - product_sticky;
  assign first = effective_sub ? product_minus_addend : {1'b0, sum};

  // Both differences are registered and the borrow picks one in stage 3,
  // because the borrow of a 101-bit sum arrives too late to steer a
  // 101-bit select in this stage.
  logic              s2_negative;
  logic              s2_prod_sign;
  logic              s2_addend_sign;
  logic              s2_zero_sign;
  logic              s2_special_nan;
  logic              s2_special_inf;
  logic              s2_special_sign;
  sexp_t             s2_shift_limit;
  sexp_t             s2_clamp_count;
  sexp_t             s2_top_exp;
  window_t           s2_first;
  window_t           s2_second;

  always_ff @(posedge clk) begin
    s2_negative      <= effective_sub && first[Window+1];
    s2_prod_sign     <= s1_prod_sign;
    s2_addend_sign   <= s1_addend_sign;
    s2_zero_sign     <= s1_prod_sign && !effective_sub;
    s2_special_nan   <= s1_special_nan;
    s2_special_inf   <= s1_special_inf;
    s2_special_sign  <= s1_special_sign;
    s2_shift_limit   <= s1_base_exp + sexp_t'(LimitOffset);
    s2_clamp_count   <= s1_base_exp + sexp_t'(LimitOffset - Pad);
    s2_top_exp       <= s1_base_exp + sexp_t'(ExpOffset - Pad);
    s2_first         <= first[Window:0];
    s2_second        <= addend_minus_product;
  end

  // ---------------------------------------------------------------------------
  // Stage 3: pick the difference, leading-zero count and exponent
  // ---------------------------------------------------------------------------

  logic result_sign;
  window_t magnitude;
  logic [1:0][ShiftBits-1:0] leading_zeros;
  logic [1:0][ShiftBits-1:0] candidate_shift;
  sexp_t [1:0] candidate_exp;
  logic [ShiftBits-1:0] norm_shift;
  logic underflow;
  logic exact_zero;
  sexp_t result_exp;

  assign result_sign = s2_negative ? s2_addend_sign : s2_prod_sign;
  assign magnitude = s2_negative ? s2_second : s2_first;
  assign exact_zero = !s2_negative && (s2_first == '0);
  assign underflow = s2_shift_limit < 0;

  // Both candidates get their own count, shift and exponent, and the borrow
  // picks among the results. Never normalize below the smallest normal
  // exponent. The limit and the exponent terms come registered from stage 2.
  assign leading_zeros[0] = count_leading_zeros(s2_first);
  assign leading_zeros[1] = count_leading_zeros(s2_second);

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

  always_comb begin
    if (underflow || exact_zero) begin
      norm_shift = '0;
      result_exp = s2_top_exp + sexp_t'(Pad);
    end else begin
      norm_shift = candidate_shift[s2_negative];
      result_exp = candidate_exp[s2_negative];
    end
  end

  logic                    s3_sign;
  logic                    s3_zero;
  logic                    s3_zero_sign;
  logic                    s3_overflow;
  logic                    s3_special_nan;
  logic                    s3_special_inf;
  logic                    s3_special_sign;
  logic    [  ExpBits-1:0] s3_exp;
  logic    [ShiftBits-1:0] s3_shift;
  window_t                 s3_magnitude;

  always_ff @(posedge clk) begin
    s3_sign         <= result_sign;
    s3_zero         <= exact_zero || underflow;
    s3_zero_sign    <= exact_zero ? s2_zero_sign : result_sign;
    s3_overflow     <= result_exp >= sexp_t'(ExpMax);
    s3_special_nan  <= s2_special_nan;
    s3_special_inf  <= s2_special_inf;
    s3_special_sign <= s2_special_sign;
    s3_exp          <= ExpBits'(result_exp);
    s3_shift        <= norm_shift;
    s3_magnitude    <= magnitude;
  end

  // ---------------------------------------------------------------------------
  // Stage 4: normalize, round and pack
  // ---------------------------------------------------------------------------

  norm_t normalized;
  logic [M-1:0] mantissa;
  logic round_bit;
  logic sticky_bit;
  logic round_up;
  logic [ResultBits-2:0] packed_value;
  logic [ResultBits-2:0] rounded;

  assign normalized = norm_t'(s3_magnitude) << s3_shift;
  assign mantissa = normalized[Top-:M];
  assign round_bit = normalized[Top-M];
  assign sticky_bit = |normalized[Top-M-1:0];
  assign round_up = round_bit && (sticky_bit || mantissa[0]);

  // A clear hidden bit means a subnormal, and the carry of the rounding
  // increment moves into the exponent field by itself
  assign packed_value = {(mantissa[M-1] ? s3_exp : ExpBits'(0)), mantissa[M-2:0]};
  assign rounded = packed_value + (ResultBits - 1)'(round_up);

  always_comb begin
    if (s3_special_nan) begin
      result_o = QuietNan;
    end else if (s3_special_inf) begin
      result_o = PosInf | {s3_special_sign, {(ResultBits - 1) {1'b0}}};
    end else if (s3_zero) begin
      result_o = {s3_zero_sign, {(ResultBits - 1) {1'b0}}};
    end else if (s3_overflow) begin
      result_o = PosInf | {s3_sign, {(ResultBits - 1) {1'b0}}};
    end else begin
      result_o = {s3_sign, rounded};
    end
  end

endmodule
