// One lane of the FMA pipe, for FP32 arithmetic, compares, conversions and
// FP16x2. FADD and FMUL run through the fused datapath as a * 1 + b and
// a * b + (-0), and I2F and U2F as hi * 2^16 + lo on the two integer halves, so
// every rounded result comes from one rounding step. Compares and float to
// integer conversions take two stages and are carried to the output.
module gsc_fma_lane (
    input  logic           clk,
    input  gsc_pkg::op_e   op_i,
    input  gsc_pkg::word_t a_i,
    input  gsc_pkg::word_t b_i,
    input  gsc_pkg::word_t c_i,
    output gsc_pkg::word_t result_o
);

  import gsc_pkg::*;

  localparam int SingleExp = 8;
  localparam int SingleMant = 24;
  localparam int HalfExp = 5;
  localparam int HalfMant = 11;
  localparam word_t SingleOne = 32'h3f80_0000;
  localparam word_t SingleNegZero = 32'h8000_0000;
  localparam logic [15:0] HalfOne = 16'h3c00;
  localparam logic [15:0] HalfNegZero = 16'h8000;
  localparam logic [SingleExp-1:0] IntExp = 8'd150;
  localparam logic [SingleExp-1:0] ScaleExp = 8'd143;
  localparam int SingleAlignBias = SingleMant + 2 - 127;
  localparam int HalfAlignBias = HalfMant + 2 - 15;
  localparam int SingleAlignBits = SingleExp + 5;
  localparam int HalfAlignBits = HalfExp + 5;

  typedef logic signed [SingleAlignBits-1:0] single_align_t;
  typedef logic signed [HalfAlignBits-1:0] half_align_t;

  typedef enum logic [1:0] {
    SelSingle,
    SelHalf,
    SelDirect
  } sel_e;

  typedef struct packed {
    logic sign;
    logic infinity;
    logic nan;
    logic [SingleExp-1:0] exponent;
    logic [SingleMant-1:0] mant;
  } single_t;

  typedef struct packed {
    logic sign;
    logic infinity;
    logic nan;
    logic [HalfExp-1:0] exponent;
    logic [HalfMant-1:0] mant;
  } half_t;

  function automatic single_t unpack_single(word_t value);
    single_t unpacked;
    logic [SingleExp-1:0] field;
    field = value[30:23];
    unpacked.sign = value[31];
    unpacked.infinity = (field == '1) && (value[22:0] == '0);
    unpacked.nan = (field == '1) && (value[22:0] != '0);
    unpacked.exponent = (field == '0) ? SingleExp'(1) : field;
    unpacked.mant = {field != '0, value[22:0]};
    return unpacked;
  endfunction

  function automatic half_t unpack_half(logic [15:0] value);
    half_t unpacked;
    logic [HalfExp-1:0] field;
    field = value[14:10];
    unpacked.sign = value[15];
    unpacked.infinity = (field == '1) && (value[9:0] == '0);
    unpacked.nan = (field == '1) && (value[9:0] != '0);
    unpacked.exponent = (field == '0) ? HalfExp'(1) : field;
    unpacked.mant = {field != '0, value[9:0]};
    return unpacked;
  endfunction

  function automatic logic is_nan(logic [30:0] value);
    return (value[30:23] == '1) && (value[22:0] != '0);
  endfunction

  // Exponent of a format field, with subnormals at the smallest normal.
  // Bit 0 is formed from the upper bits alone, so the alignment adders do not
  // wait on the zero test that also drives the hidden bit into the multiplier.
  function automatic logic [SingleExp-1:0] single_exp(logic [SingleExp-1:0] field);
    return {field[SingleExp-1:1], field[0] | (field[SingleExp-1:1] == '0)};
  endfunction

  function automatic logic [HalfExp-1:0] half_exp(logic [HalfExp-1:0] field);
    return {field[HalfExp-1:1], field[0] | (field[HalfExp-1:1] == '0)};
  endfunction

  // Unsigned key that orders floats with -0 below +0
  function automatic word_t order_key(word_t value);
    return value[31] ? ~value : (value | 32'h8000_0000);
  endfunction

  // FP32 operand select

  word_t   x_word;
  word_t   y_word;
  word_t   z_word;
  single_t x_single;
  single_t y_single;
  single_t z_single;
  single_t x_core;
  single_t y_core;
  single_t z_core;
  logic    int_convert;
  logic    int_signed;
  logic [15:0] int_high;

  always_comb begin
    x_word = a_i;
    y_word = b_i;
    z_word = c_i;
    if (op_i == OpFadd) begin
      y_word = SingleOne;
      z_word = b_i;
    end else if (op_i == OpFmul) begin
      z_word = SingleNegZero;
    end
  end

  assign x_single = unpack_single(x_word);
  assign y_single = unpack_single(y_word);
  assign z_single = unpack_single(z_word);

  assign int_convert = (op_i == OpI2f) || (op_i == OpU2f);
  assign int_signed = (op_i == OpI2f) && a_i[31];
  assign int_high = int_signed ? (16'd0 - a_i[31:16]) : a_i[31:16];

  // Integer halves as operands
  always_comb begin
    x_core = x_single;
    y_core = y_single;
    z_core = z_single;
    if (int_convert) begin
      x_core = '{
          sign: int_signed,
          infinity: 1'b0,
          nan: 1'b0,
          exponent: IntExp,
          mant: SingleMant'(int_high)
      };
      y_core = '{sign: 1'b0, infinity: 1'b0, nan: 1'b0, exponent: ScaleExp, mant: 24'h80_0000};
      z_core = '{
          sign: 1'b0,
          infinity: 1'b0,
          nan: 1'b0,
          exponent: IntExp,
          mant: SingleMant'(a_i[15:0])
      };
    end
  end

  // Raw multiplier mantissas
  logic [SingleMant-1:0] a_mant;
  logic [SingleMant-1:0] b_mant;

  assign a_mant = {a_i[30:23] != '0, a_i[22:0]};
  assign b_mant = {b_i[30:23] != '0, b_i[22:0]};

  // Addend alignment, picked last
  single_align_t single_fma_align;
  single_align_t single_add_align;
  single_align_t single_align;

  assign single_fma_align = single_align_t'(single_exp(
      a_i[30:23]
  )) + single_align_t'(single_exp(
      b_i[30:23]
  )) - single_align_t'(single_exp(
      c_i[30:23]
  )) + single_align_t'(SingleAlignBias);
  assign single_add_align = single_align_t'(single_exp(
      a_i[30:23]
  )) - single_align_t'(single_exp(
      b_i[30:23]
  )) + single_align_t'(127 + SingleAlignBias);

  // FMUL takes the FFMA alignment, which is harmless with its zero addend
  always_comb begin
    if (int_convert) begin
      single_align = single_align_t'(int'(ScaleExp) + SingleAlignBias);
    end else if (op_i == OpFadd) begin
      single_align = single_add_align;
    end else begin
      single_align = single_fma_align;
    end
  end

  // Zero product, picked last
  logic single_prod_zero;

  always_comb begin
    if (int_convert) begin
      single_prod_zero = (a_i[31:16] == '0);
    end else if (op_i == OpFadd) begin
      single_prod_zero = (a_mant == '0);
    end else begin
      single_prod_zero = (a_mant == '0) || (b_mant == '0);
    end
  end

  // FP32 datapath
  word_t single_result;

  gsc_fma_core #(
      .ExpBits (SingleExp),
      .MantBits(SingleMant)
  ) u_single (
      .clk,
      .sign_i  ({z_core.sign, y_core.sign, x_core.sign}),
      .inf_i   ({z_core.infinity, y_core.infinity, x_core.infinity}),
      .nan_i   ({z_core.nan, y_core.nan, x_core.nan}),
      .exp_i   ({z_core.exponent, y_core.exponent, x_core.exponent}),
      .mant_i  ({z_core.mant, y_core.mant, x_core.mant}),
      .mult_i  ({b_mant, a_mant}),
      .align_i (single_align),
      .prod_zero_i(single_prod_zero),
      .unit_y_i((op_i == OpFadd) || int_convert),
      .result_o(single_result)
  );

  // FP16x2 halves

  logic [1:0][15:0] half_result;

  for (genvar h = 0; h < 2; h++) begin : g_half
    logic [15:0] x_bits;
    logic [15:0] y_bits;
    logic [15:0] z_bits;
    half_t x_half;
    half_t y_half;
    half_t z_half;
    logic [HalfMant-1:0] a_mant_half;
    logic [HalfMant-1:0] b_mant_half;
    half_align_t fma_align;
    half_align_t add_align;
    half_align_t align;

    // Half operand select
    always_comb begin
      x_bits = a_i[16*h+:16];
      y_bits = b_i[16*h+:16];
      z_bits = c_i[16*h+:16];
      if (op_i == OpHadd2) begin
        y_bits = HalfOne;
        z_bits = b_i[16*h+:16];
      end else if (op_i == OpHmul2) begin
        z_bits = HalfNegZero;
      end
    end

    assign x_half = unpack_half(x_bits);
    assign y_half = unpack_half(y_bits);
    assign z_half = unpack_half(z_bits);
    assign a_mant_half = {a_i[16*h+10+:5] != '0, a_i[16*h+:10]};
    assign b_mant_half = {b_i[16*h+10+:5] != '0, b_i[16*h+:10]};

    // Half addend alignment
    assign fma_align = half_align_t'(half_exp(
        a_i[16*h+10+:5]
    )) + half_align_t'(half_exp(
        b_i[16*h+10+:5]
    )) - half_align_t'(half_exp(
        c_i[16*h+10+:5]
    )) + half_align_t'(HalfAlignBias);
    assign add_align = half_align_t'(half_exp(
        a_i[16*h+10+:5]
    )) - half_align_t'(half_exp(
        b_i[16*h+10+:5]
    )) + half_align_t'(15 + HalfAlignBias);
    assign align = (op_i == OpHadd2) ? add_align : fma_align;

    gsc_fma_core #(
        .ExpBits (HalfExp),
        .MantBits(HalfMant)
    ) u_half (
        .clk,
        .sign_i  ({z_half.sign, y_half.sign, x_half.sign}),
        .inf_i   ({z_half.infinity, y_half.infinity, x_half.infinity}),
        .nan_i   ({z_half.nan, y_half.nan, x_half.nan}),
        .exp_i   ({z_half.exponent, y_half.exponent, x_half.exponent}),
        .mant_i  ({z_half.mant, y_half.mant, x_half.mant}),
        .mult_i  ({b_mant_half, a_mant_half}),
        .align_i (align),
        .prod_zero_i((a_mant_half == '0) || ((op_i != OpHadd2) && (b_mant_half == '0))),
        .unit_y_i(op_i == OpHadd2),
        .result_o(half_result[h])
    );
  end

  // Compares and float to integer

  // These take two stages, the compares and the truncating shift in the first
  // and the select, saturation and negation in the second. That leaves only
  // the compares behind the operand fan-out of stage 1.
  localparam int TruncBase = 158;

  logic a_nan;
  logic b_nan;
  logic [SingleExp-1:0] a_exp;
  logic [8:0] trunc_shift;
  word_t magnitude;
  logic at_least_2p32;

  assign a_nan = is_nan(a_i[30:0]);
  assign b_nan = is_nan(b_i[30:0]);
  assign a_exp = (a_i[30:23] == '0) ? SingleExp'(1) : a_i[30:23];
  assign trunc_shift = 9'(TruncBase) - 9'(a_exp);
  assign magnitude = (a_exp > SingleExp'(TruncBase) || trunc_shift > 9'd31) ? '0 :
      ({a_i[30:23] != '0, a_i[22:0], 8'b0} >> trunc_shift[4:0]);
  assign at_least_2p32 = a_exp > SingleExp'(TruncBase);

  // Stage 1 register
  op_e   s1_op;
  word_t s1_a;
  word_t s1_b;
  logic  s1_a_nan;
  logic  s1_b_nan;
  logic  s1_both_zero;
  logic  s1_same;
  logic  s1_key_less;
  word_t s1_magnitude;
  logic  s1_at_least_2p32;

  always_ff @(posedge clk) begin
    s1_op            <= op_i;
    s1_a             <= a_i;
    s1_b             <= b_i;
    s1_a_nan         <= a_nan;
    s1_b_nan         <= b_nan;
    s1_both_zero     <= (a_i[30:0] == '0) && (b_i[30:0] == '0);
    s1_same          <= a_i == b_i;
    s1_key_less      <= order_key(a_i) < order_key(b_i);
    s1_magnitude     <= magnitude;
    s1_at_least_2p32 <= at_least_2p32;
  end

  // Ordered compare
  logic  ordered;
  logic  equal;
  logic  less;
  word_t min_value;
  word_t max_value;

  assign ordered = !s1_a_nan && !s1_b_nan;
  assign equal = ordered && (s1_same || s1_both_zero);
  assign less = ordered && !s1_both_zero && s1_key_less;

  // Min and max
  always_comb begin
    if (s1_a_nan && s1_b_nan) begin
      min_value = CanonicalNan;
      max_value = CanonicalNan;
    end else if (s1_a_nan) begin
      min_value = s1_b;
      max_value = s1_b;
    end else if (s1_b_nan) begin
      min_value = s1_a;
      max_value = s1_a;
    end else begin
      min_value = s1_key_less ? s1_a : s1_b;
      max_value = s1_key_less ? s1_b : s1_a;
    end
  end

  // Saturating conversions
  logic  at_least_2p31;
  word_t to_signed;
  word_t to_unsigned;

  assign at_least_2p31 = s1_at_least_2p32 || s1_magnitude[31];

  always_comb begin
    if (s1_a_nan) begin
      to_signed = '0;
    end else if (!s1_a[31]) begin
      to_signed = at_least_2p31 ? 32'h7fff_ffff : s1_magnitude;
    end else if (s1_at_least_2p32 || (s1_magnitude > 32'h8000_0000)) begin
      to_signed = 32'h8000_0000;
    end else begin
      to_signed = 32'd0 - s1_magnitude;
    end
  end

  always_comb begin
    if (s1_a_nan || s1_a[31]) begin
      to_unsigned = '0;
    end else begin
      to_unsigned = s1_at_least_2p32 ? 32'hffff_ffff : s1_magnitude;
    end
  end

  // Result select and pipeline

  sel_e  select;
  word_t direct;

  always_comb begin
    unique case (op_i)
      OpFfma, OpFadd, OpFmul, OpI2f, OpU2f: select = SelSingle;
      OpHfma2, OpHadd2, OpHmul2: select = SelHalf;
      default: select = SelDirect;
    endcase
  end

  always_comb begin
    unique case (s1_op)
      OpFmin: direct = min_value;
      OpFmax: direct = max_value;
      OpFseteq: direct = word_t'(equal);
      OpFsetlt: direct = word_t'(less);
      OpFsetle: direct = word_t'(less || equal);
      OpF2i: direct = to_signed;
      OpF2u: direct = to_unsigned;
      default: direct = '0;
    endcase
  end

  // Select and direct delay line
  localparam int unsigned Carry = FmaLatency - 1;

  sel_e  [Carry-1:0] select_q;
  word_t [Carry-2:0] direct_q;

  always_ff @(posedge clk) begin
    select_q[0] <= select;
    direct_q[0] <= direct;
    for (int i = 1; i < Carry; i++) begin
      select_q[i] <= select_q[i-1];
    end
    for (int i = 1; i < Carry - 1; i++) begin
      direct_q[i] <= direct_q[i-1];
    end
  end

  // Output register
  always_ff @(posedge clk) begin
    unique case (select_q[Carry-1])
      SelSingle: result_o <= single_result;
      SelHalf:   result_o <= {half_result[1], half_result[0]};
      default:   result_o <= direct_q[Carry-2];
    endcase
  end

endmodule
