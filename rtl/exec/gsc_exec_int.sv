// INT and byte-SIMD pipe of eight lanes in three stages. Stage 1 only latches
// the operands, because every operand bit fans out from the collector's dispatch
// register into each unit of the lane. Stage 2 does the single-cycle operations,
// the multiply down to a sum and a carry row and the SAD byte differences, and
// stage 3 adds the two rows and accumulates SAD.
module gsc_exec_int (
    input  logic               clk,
    input  logic               rst_ni,
    input  gsc_pkg::ex_req_t   req_i,
    output gsc_pkg::wb_t       wb_o,
    output gsc_pkg::slot_vec_t busy_slots_o
);

  import gsc_pkg::*;

  typedef enum logic [1:0] {
    SelDirect,
    SelLow,
    SelHigh,
    SelSad
  } sel_e;

  // Opcode decode
  sel_e select;
  logic multiply;
  logic shift_op;

  always_comb begin
    unique case (req_i.op)
      OpMullo: select = SelLow;
      OpMulhi, OpMulhiu: select = SelHigh;
      OpSad: select = SelSad;
      default: select = SelDirect;
    endcase
  end

  assign multiply = (req_i.op inside {OpMullo, OpMulhi, OpMulhiu});
  assign shift_op = (req_i.op inside {OpShl, OpShr, OpSra});

  // Control pipeline
  op_e  s1_op;
  sel_e s1_select;
  logic s1_signed_high;
  sel_e s2_select;

  always_ff @(posedge clk) begin
    s1_op          <= req_i.op;
    s1_select      <= select;
    s1_signed_high <= (req_i.op == OpMulhi);
    s2_select      <= s1_select;
  end

  lanes_t result;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    // Stage 1 operand latch
    word_t a;
    word_t b;
    word_t c;
    word_t multiplicand;
    word_t multiplier;
    logic [4:0] shift;

    // The multiplier and the shifter get their own operand flops, held at zero
    // for other opcodes. This cuts the fan-out of a and b, which otherwise costs
    // a third of the stage, and keeps synthesis from merging the copies.
    always_ff @(posedge clk) begin
      a            <= req_i.a[lane];
      b            <= req_i.b[lane];
      c            <= req_i.c[lane];
      multiplicand <= multiply ? req_i.a[lane] : '0;
      multiplier   <= multiply ? req_i.b[lane] : '0;
      shift        <= shift_op ? req_i.b[lane][4:0] : '0;
    end

    // Stage 2 single-cycle operations
    word_t direct;
    word_t sum;
    word_t difference;
    logic  less_signed;
    logic  less_unsigned;
    logic  equal;
    word_t average;

    assign sum = a + b;
    assign difference = a - b;
    assign less_unsigned = a < b;
    assign less_signed = (a[31] != b[31]) ? a[31] : less_unsigned;
    assign equal = (a == b);

    // Byte averages, rounded up
    for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_avg
      logic [8:0] byte_sum;
      assign byte_sum = {1'b0, a[8*byte_index+:8]} + {1'b0, b[8*byte_index+:8]} + 9'd1;
      assign average[8*byte_index+:8] = 8'(byte_sum >> 1);
    end

    // Direct result select
    always_comb begin
      unique case (s1_op)
        OpAdd: direct = sum;
        OpSub: direct = difference;
        OpAnd: direct = a & b;
        OpOr: direct = a | b;
        OpXor: direct = a ^ b;
        OpShl: direct = a << shift;
        OpShr: direct = a >> shift;
        OpSra: direct = word_t'($signed(a) >>> shift);
        OpMin: direct = less_signed ? a : b;
        OpMax: direct = less_signed ? b : a;
        OpMinu: direct = less_unsigned ? a : b;
        OpMaxu: direct = less_unsigned ? b : a;
        OpSeteq: direct = word_t'(equal);
        OpSetne: direct = word_t'(!equal);
        OpSetlt: direct = word_t'(less_signed);
        OpSetle: direct = word_t'(less_signed || equal);
        OpSetltu: direct = word_t'(less_unsigned);
        OpSetleu: direct = word_t'(less_unsigned || equal);
        OpSel: direct = (a != '0) ? b : c;
        OpAvg: direct = average;
        OpMovi: direct = b;
        OpS2r: direct = a;
        default: direct = '0;
      endcase
    end

    // Carry-save multiplier
    localparam int ProductBits = 2 * WordBits;
    localparam int Rows = WordBits + 3;

    typedef logic [ProductBits-1:0] row_t;

    word_t fix_multiplier;
    word_t fix_multiplicand;
    row_t [Rows-1:0] rows;
    row_t array_sum;
    row_t array_carry;

    assign fix_multiplier   = (s1_signed_high && multiplicand[WordBits-1]) ? multiplier : '0;
    assign fix_multiplicand = (s1_signed_high && multiplier[WordBits-1]) ? multiplicand : '0;

    // Partial product rows
    for (genvar row = 0; row < WordBits; row++) begin : g_partial
      assign rows[row] = multiplier[row] ? (row_t'(multiplicand) << row) : '0;
    end

    // Two inverted rows and a constant take the signed correction of MULHI off
    // the upper half, so the array itself stays unsigned
    assign rows[WordBits]   = {~fix_multiplier, {WordBits{1'b0}}};
    assign rows[WordBits+1] = {~fix_multiplicand, {WordBits{1'b0}}};
    assign rows[WordBits+2] = row_t'(2) << WordBits;

    gsc_carry_save_array #(
        .Rows(Rows),
        .Bits(ProductBits)
    ) u_multiplier (
        .rows_i (rows),
        .sum_o  (array_sum),
        .carry_o(array_carry)
    );

    // SAD byte differences
    logic [3:0][7:0] byte_diff;
    logic [9:0] diff_sum;

    for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_sad
      logic [7:0] a_byte;
      logic [7:0] b_byte;
      assign a_byte = a[8*byte_index+:8];
      assign b_byte = b[8*byte_index+:8];
      assign byte_diff[byte_index] = (a_byte > b_byte) ? (a_byte - b_byte) : (b_byte - a_byte);
    end

    assign diff_sum = 10'(byte_diff[0]) + 10'(byte_diff[1]) + 10'(byte_diff[2]) + 10'(byte_diff[3]);

    // Stage 2 register
    word_t s2_direct;
    word_t s2_c;
    row_t s2_product_sum;
    row_t s2_product_carry;
    logic [9:0] s2_diff_sum;

    always_ff @(posedge clk) begin
      s2_direct        <= direct;
      s2_c             <= c;
      s2_product_sum   <= array_sum;
      s2_product_carry <= array_carry;
      s2_diff_sum      <= diff_sum;
    end

    // Stage 3 product and SAD

    // We add the product in 8-bit blocks formed for both carries. Synthesis
    // sizes one long sum to just meet its own estimate, which misses the clock
    // once wired.
    /* verilator lint_off UNUSEDSIGNAL */
    // The carry out of the top block is dropped modulo 2^64
    logic carry_out;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [ProductBits-1:0] product;
    word_t sad;

    gsc_carry_select_adder #(
        .Width (ProductBits),
        .Blocks(8)
    ) u_product (
        .a_i    (s2_product_sum),
        .b_i    (s2_product_carry),
        .carry_i(1'b0),
        .sum_o  (product),
        .carry_o(carry_out)
    );

    assign sad = s2_c + 32'(s2_diff_sum);

    // Result select
    always_ff @(posedge clk) begin
      unique case (s2_select)
        SelLow:  result[lane] <= product[WordBits-1:0];
        SelHigh: result[lane] <= product[ProductBits-1:WordBits];
        SelSad:  result[lane] <= sad;
        default: result[lane] <= s2_direct;
      endcase
    end
  end

  // Writeback tags
  gsc_exec_tag #(
      .Depth(IntLatency)
  ) u_tag (
      .clk,
      .rst_ni,
      .req_i,
      .data_i(result),
      .wb_o,
      .busy_slots_o
  );

endmodule
