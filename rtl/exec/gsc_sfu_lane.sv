// One SFU lane, which computes RCP, RSQ, EX2 and LG2 by table lookup and
// quadratic interpolation. Stage 1 reduces the argument to a table segment and
// an offset h, stage 2 reads the coefficients, squares h and forms the exponent
// base, and stage 3 reduces the polynomial terms to a sum and a carry row.
// Stage 4 adds them, and stages 5 and 6 normalize, round to nearest even and
// pack. Arguments that reduce to the start of the range (powers of two,
// integer EX2 arguments) give exact results.
module gsc_sfu_lane (
    input  logic           clk,
    input  gsc_pkg::op_e   op_i,
    input  gsc_pkg::word_t a_i,
    output gsc_pkg::word_t result_o
);

  import gsc_pkg::*;

  localparam int YFrac = 28;
  localparam int YBits = 31;
  localparam int SigBits = 30;
  localparam int LogBits = 38;
  localparam int FixedFrac = 30;
  localparam int FixedBits = 40;
  localparam int ExpBits = 11;
  localparam word_t PosInf = 32'h7f80_0000;
  localparam word_t NegInf = 32'hff80_0000;
  localparam word_t PosZero = 32'h0000_0000;

  typedef enum logic [2:0] {
    TableRcp = 3'd0,
    TableRsqEven = 3'd1,
    TableRsqOdd = 3'd2,
    TableEx2 = 3'd3,
    TableLg2 = 3'd4
  } table_e;

  typedef logic signed [ExpBits-1:0] sexp_t;

  // Stage 1 argument reduction

  logic        sign;
  logic [ 7:0] field;
  logic        is_nan;
  logic        is_inf;
  logic        is_zero;
  logic [23:0] mant;
  logic [ 4:0] leading_zeros;
  logic [22:0] norm_fraction;
  logic [ 7:0] effective_field;
  logic        unbiased_odd;

  assign sign = a_i[31];
  assign field = a_i[30:23];
  assign is_nan = (field == '1) && (a_i[22:0] != '0);
  assign is_inf = (field == '1) && (a_i[22:0] == '0);
  assign is_zero = (a_i[30:0] == '0);
  assign mant = {field != '0, a_i[22:0]};

  gsc_leading_zeros #(
      .Width(24)
  ) u_zeros (
      .value_i(mant),
      .count_o(leading_zeros)
  );

  assign norm_fraction = 23'(mant << leading_zeros);
  assign effective_field = (field == '0) ? 8'd1 : field;
  assign unbiased_odd = !(effective_field[0] ^ leading_zeros[0]);

  // EX2 fixed-point argument
  logic ex2_large;
  logic [7:0] ex2_shift;
  logic [FixedBits-1:0] fixed_magnitude;
  logic [FixedFrac-1:0] magnitude_fraction;
  logic [FixedFrac-1:0] lower_set;
  logic fraction_nonzero;
  sexp_t magnitude_integer;
  sexp_t ex2_integer;
  logic [FixedFrac-1:0] ex2_fraction;

  assign ex2_large = effective_field >= 8'd136;
  assign ex2_shift = 8'd136 - effective_field;
  assign fixed_magnitude = {mant, {(FixedBits - 24) {1'b0}}} >> ex2_shift;
  assign magnitude_fraction = fixed_magnitude[FixedFrac-1:0];
  assign magnitude_integer = sexp_t'(fixed_magnitude[FixedBits-1:FixedFrac]);
  assign fraction_nonzero = (magnitude_fraction != '0);

  // We negate without a carry chain. The fraction of -m flips every bit above
  // the lowest set bit of m, and the integer part is ~I, plus one that stage 2
  // adds when the fraction is zero.
  assign lower_set[0] = 1'b0;
  for (genvar position = 1; position < FixedFrac; position++) begin : g_lower_set
    assign lower_set[position] = |magnitude_fraction[position-1:0];
  end

  always_comb begin
    if (!sign) begin
      ex2_integer  = magnitude_integer;
      ex2_fraction = magnitude_fraction;
    end else begin
      ex2_integer  = ~magnitude_integer;
      ex2_fraction = magnitude_fraction ^ lower_set;
    end
  end

  table_e table_select;
  logic [6:0] index;
  logic [22:0] offset;
  logic exact;
  logic out_sign;
  logic special;
  word_t special_value;

  // Table select and specials
  always_comb begin
    table_select = TableRcp;
    index = norm_fraction[22:16];
    offset = {norm_fraction[15:0], 7'b0};
    exact = (norm_fraction == '0);
    out_sign = 1'b0;
    special = 1'b0;
    special_value = CanonicalNan;
    unique case (op_i)
      OpRsq: begin
        table_select = unbiased_odd ? TableRsqOdd : TableRsqEven;
        exact = (norm_fraction == '0) && !unbiased_odd;
        if (is_nan || (sign && !is_zero)) begin
          special = 1'b1;
        end else if (is_zero) begin
          special = 1'b1;
          special_value = {sign, PosInf[30:0]};
        end else if (is_inf) begin
          special = 1'b1;
          special_value = PosZero;
        end
      end
      OpEx2: begin
        table_select = TableEx2;
        index = ex2_fraction[29:23];
        offset = ex2_fraction[22:0];
        exact = !fraction_nonzero;
        if (is_nan) begin
          special = 1'b1;
        end else if (is_inf || ex2_large) begin
          special = 1'b1;
          special_value = sign ? PosZero : PosInf;
        end
      end
      OpLg2: begin
        table_select = TableLg2;
        if (is_nan || (sign && !is_zero)) begin
          special = 1'b1;
        end else if (is_zero) begin
          special = 1'b1;
          special_value = NegInf;
        end else if (is_inf) begin
          special = 1'b1;
          special_value = PosInf;
        end
      end
      default: begin
        out_sign = sign;
        if (is_nan) begin
          special = 1'b1;
        end else if (is_zero) begin
          special = 1'b1;
          special_value = {sign, PosInf[30:0]};
        end else if (is_inf) begin
          special = 1'b1;
          special_value = {sign, 31'b0};
        end
      end
    endcase
  end

  // Stage 1 register
  op_e s1_op;
  logic s1_log;
  logic s1_exact;
  logic s1_sign;
  logic s1_special;
  word_t s1_special_value;
  logic [7:0] s1_field;
  logic [4:0] s1_leading_zeros;
  sexp_t s1_ex2_integer;
  logic s1_ex2_carry;
  table_e s1_table;
  logic [6:0] s1_index;
  logic [22:0] s1_offset;

  always_ff @(posedge clk) begin
    s1_op            <= op_i;
    s1_log           <= (op_i == OpLg2);
    s1_exact         <= exact;
    s1_sign          <= out_sign;
    s1_special       <= special;
    s1_special_value <= special_value;
    s1_field         <= effective_field;
    s1_leading_zeros <= leading_zeros;
    s1_ex2_integer   <= ex2_integer;
    s1_ex2_carry     <= sign && !fraction_nonzero;
    s1_table         <= table_select;
    s1_index         <= index;
    s1_offset        <= offset;
  end

  // Stage 2 coefficients, h squared

  logic [29:0] c0;
  logic [23:0] c1;
  logic [15:0] c2;
  logic [15:0] offset_square;

  gsc_sfu_table u_table (
      .table_i(s1_table),
      .index_i(s1_index),
      .c0_o   (c0),
      .c1_o   (c1),
      .c2_o   (c2)
  );

  assign offset_square = 16'((32'(s1_offset[22:7]) * 32'(s1_offset[22:7])) >> 16);

  // Exponent base, kept out of stage 1 where it would follow the leading-zero count
  sexp_t unbiased;
  sexp_t exp_base;

  assign unbiased = sexp_t'(s1_field) - sexp_t'(127) - sexp_t'(s1_leading_zeros);

  always_comb begin
    unique case (s1_op)
      OpRsq:   exp_base = sexp_t'(127) - (unbiased >>> 1);
      OpEx2:   exp_base = sexp_t'(127) + s1_ex2_integer + sexp_t'(s1_ex2_carry);
      OpLg2:   exp_base = unbiased;
      default: exp_base = sexp_t'(127) - unbiased;
    endcase
  end

  // Stage 2 register
  logic s2_log;
  logic s2_exact;
  logic s2_sign;
  logic s2_special;
  word_t s2_special_value;
  sexp_t s2_exp_base;
  logic [29:0] s2_c0;
  logic [23:0] s2_c1;
  logic [15:0] s2_c2;
  logic [22:0] s2_offset;
  logic [15:0] s2_square;

  always_ff @(posedge clk) begin
    s2_log           <= s1_log;
    s2_exact         <= s1_exact;
    s2_sign          <= s1_sign;
    s2_special       <= s1_special;
    s2_special_value <= s1_special_value;
    s2_exp_base      <= exp_base;
    s2_c0            <= c0;
    s2_c1            <= c1;
    s2_c2            <= c2;
    s2_offset        <= s1_offset;
    s2_square        <= offset_square;
  end

  // Stage 3 polynomial rows

  // Terms at 2^-52, modulo 2^56
  localparam int SumBits = 56;
  localparam int LinearRows = 23;
  localparam int QuadraticRows = 16;
  localparam int Rows = LinearRows + QuadraticRows + 2;

  typedef logic [SumBits-1:0] row_t;

  // The signed rows carry their sign bit inverted, and a constant row takes the
  // added weight off again. Sign extension would repeat one bit across the top
  // of the tree and give its adders a large fan-out.
  localparam row_t SignWeight = (row_t'(1) << 53) + (row_t'(1) << 46) + (row_t'(1) << 39) -
      (row_t'(1) << 24);

  row_t [Rows-1:0] rows;
  row_t sum_row;
  row_t carry_row;

  // Linear term rows
  for (genvar row = 0; row < LinearRows; row++) begin : g_linear
    logic [23:0] term;
    assign term = {~(s2_offset[row] && s2_c1[23]), s2_offset[row] ? s2_c1[22:0] : 23'b0};
    assign rows[row] = row_t'(term) << row;
  end

  // Quadratic term rows
  for (genvar row = 0; row < QuadraticRows; row++) begin : g_quadratic
    logic [15:0] term;
    assign term = {~(s2_square[row] && s2_c2[15]), s2_square[row] ? s2_c2[14:0] : 15'b0};
    assign rows[LinearRows+row] = row_t'(term) << (row + 8);
  end

  // Constant and sign weight rows
  assign rows[Rows-2] = row_t'({~s2_c0[29], s2_c0[28:0]}) << 24;
  assign rows[Rows-1] = row_t'(0) - SignWeight;

  // Carry-save reduction
  gsc_carry_save_array #(
      .Rows(Rows),
      .Bits(SumBits)
  ) u_terms (
      .rows_i (rows),
      .sum_o  (sum_row),
      .carry_o(carry_row)
  );

  // Stage 3 register
  logic  s3_log;
  logic  s3_exact;
  logic  s3_sign;
  logic  s3_special;
  word_t s3_special_value;
  sexp_t s3_exp_base;
  row_t  s3_sum_row;
  row_t  s3_carry_row;

  always_ff @(posedge clk) begin
    s3_log           <= s2_log;
    s3_exact         <= s2_exact;
    s3_sign          <= s2_sign;
    s3_special       <= s2_special;
    s3_special_value <= s2_special_value;
    s3_exp_base      <= s2_exp_base;
    s3_sum_row       <= sum_row;
    s3_carry_row     <= carry_row;
  end

  // Stage 4 sum at 2^-28

  // Carry-select sum, four blocks
  /* verilator lint_off UNUSEDSIGNAL */
  // The carry out of the top block is dropped modulo 2^56
  logic carry_out;
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_off UNUSEDSIGNAL */
  // The bits below 2^-28 only pass their carry up
  row_t total;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [YBits-1:0] value;

  gsc_carry_select_adder #(
      .Width (SumBits),
      .Blocks(4)
  ) u_sum (
      .a_i    (s3_sum_row),
      .b_i    (s3_carry_row),
      .carry_i(1'b0),
      .sum_o  (total),
      .carry_o(carry_out)
  );

  // Exact at the range start
  always_comb begin
    value = total[24+:YBits];
    if (s3_exact) value = s3_log ? '0 : YBits'(1) <<< YFrac;
  end

  // Stage 4 register
  logic s4_log;
  logic s4_sign;
  logic s4_special;
  word_t s4_special_value;
  sexp_t s4_exp_base;
  logic signed [YBits-1:0] s4_value;

  always_ff @(posedge clk) begin
    s4_log           <= s3_log;
    s4_sign          <= s3_sign;
    s4_special       <= s3_special;
    s4_special_value <= s3_special_value;
    s4_exp_base      <= s3_exp_base;
    s4_value         <= value;
  end

  // Stage 5 normalize, LG2 count

  logic [SigBits-1:0] significand;
  sexp_t exponent;
  logic signed [LogBits-1:0] log_sum;
  logic [LogBits-2:0] log_magnitude;
  logic [5:0] log_zeros;

  assign log_sum = (LogBits'(s4_exp_base) <<< YFrac) + LogBits'(s4_value);

  // Carry-free LG2 negate
  logic [LogBits-2:0] log_lower_set;

  assign log_lower_set[0] = 1'b0;
  for (genvar position = 1; position < LogBits - 1; position++) begin : g_log_lower_set
    assign log_lower_set[position] = |log_sum[position-1:0];
  end

  assign log_magnitude = log_sum[LogBits-1] ? (log_sum[LogBits-2:0] ^ log_lower_set) :
      log_sum[LogBits-2:0];

  gsc_leading_zeros #(
      .Width(LogBits - 1)
  ) u_log_zeros (
      .value_i(log_magnitude),
      .count_o(log_zeros)
  );

  // The table generator checks that y stays below 2
  always_comb begin
    if (s4_value[YFrac]) begin
      significand = {s4_value[YFrac:0], 1'b0};
      exponent = s4_exp_base;
    end else begin
      significand = {s4_value[YFrac-1:0], 2'b0};
      exponent = s4_exp_base - sexp_t'(1);
    end
  end

  // Subnormal shift, never for LG2
  logic [5:0] denormal_shift;

  always_comb begin
    denormal_shift = 6'd0;
    if (!s4_log && (exponent < sexp_t'(1))) begin
      denormal_shift = (exponent < sexp_t'(-30)) ? 6'd31 : 6'(sexp_t'(1) - exponent);
    end
  end

  // Stage 5 register
  logic                s5_log;
  logic                s5_sign;
  logic                s5_special;
  word_t               s5_special_value;
  logic  [        7:0] s5_exponent;
  logic  [SigBits-1:0] s5_significand;
  logic  [LogBits-2:0] s5_log_magnitude;
  logic  [        5:0] s5_log_zeros;
  logic                s5_subnormal;
  logic                s5_overflow;
  logic  [        5:0] s5_denormal_shift;

  always_ff @(posedge clk) begin
    s5_log <= s4_log;
    s5_sign <= s4_log ? log_sum[LogBits-1] : s4_sign;
    s5_special <= s4_special || (s4_log && log_sum == '0);
    s5_special_value <= (s4_log && !s4_special) ? PosZero : s4_special_value;
    s5_exponent <= 8'(s4_log ? sexp_t'(127 + LogBits - 2 - YFrac) - sexp_t'(log_zeros) : exponent);
    s5_significand <= significand;
    s5_log_magnitude <= log_magnitude;
    s5_log_zeros <= log_zeros;
    s5_subnormal <= !s4_log && (exponent < sexp_t'(1));
    s5_overflow <= !s4_log && (exponent >= sexp_t'(255));
    s5_denormal_shift <= denormal_shift;
  end

  // Stage 6 shift, round, pack

  // The LG2 normalize shift and the subnormal shift never both move a
  // result, so each path rounds on its own and the register picks one
  localparam int RoundBlocks = 3;
  localparam int RoundBlockBits = 11;

  // Nearest-even round at bit 6
  function automatic logic [30:0] round_pack(logic [7:0] exponent_field,
                                             logic [SigBits-2:0] significand_bits, logic sticky);
    logic [30:0] packed_value;
    logic [30:0] rounded;
    logic increment;
    packed_value = {exponent_field, significand_bits[28:6]};
    rounded = packed_value;
    increment = significand_bits[5] &&
        (sticky || (significand_bits[4:0] != '0) || significand_bits[6]);
    for (int block = 0; block < RoundBlocks; block++) begin
      logic [30:0] next;
      logic [30:0] mask;
      logic ones;
      mask = (block == RoundBlocks - 1) ? (31'h7fff_ffff << (block * RoundBlockBits)) :
          (31'((1 << RoundBlockBits) - 1) << (block * RoundBlockBits));
      next = (packed_value & mask) + (31'(1) << (block * RoundBlockBits));
      ones = ((packed_value & mask) == mask);
      rounded = (rounded & ~mask) | ((increment ? next : packed_value) & mask);
      increment = increment && ones;
    end
    return rounded;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // The top bit is the hidden bit and is not packed
  logic [LogBits-2:0] log_normal;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SigBits-2:0] denormal;
  logic denormal_sticky;
  logic [30:0] log_rounded;
  logic [30:0] denormal_rounded;

  // LG2 and subnormal paths
  assign log_normal = s5_log_magnitude << s5_log_zeros;
  assign denormal = (SigBits - 1)'(s5_significand >> s5_denormal_shift);
  assign denormal_sticky = (s5_significand & ~(SigBits'('1) << s5_denormal_shift)) != '0;

  assign log_rounded = round_pack(
      s5_exponent, log_normal[LogBits-3-:SigBits-1], log_normal[6:0] != '0
  );
  assign denormal_rounded = round_pack(
      s5_subnormal ? 8'd0 : s5_exponent, denormal, denormal_sticky
  );

  // Output register
  always_ff @(posedge clk) begin
    if (s5_special) begin
      result_o <= s5_special_value;
    end else if (s5_overflow) begin
      result_o <= {s5_sign, PosInf[30:0]};
    end else begin
      result_o <= {s5_sign, s5_log ? log_rounded : denormal_rounded};
    end
  end

endmodule
