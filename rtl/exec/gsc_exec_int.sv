// INT and byte-SIMD pipe, eight lanes in IntLatency stages.
// Every operation except the multiplies and SAD is finished in the first stage
// and carried along. The 32x32 multiply forms four 16x16 partial products in
// stage 1, sums them into low and high halves in stage 2, and applies the
// signed correction with the low-half carry in stage 3.
module gsc_exec_int (
    input  logic             clk,
    input  logic             rst_ni,
    input  gsc_pkg::ex_req_t req_i,
    output gsc_pkg::wb_t     wb_o
);

  import gsc_pkg::*;

  typedef enum logic [1:0] {
    SelDirect,
    SelLow,
    SelHigh,
    SelSad
  } sel_e;

  sel_e select;
  logic signed_high;

  always_comb begin
    unique case (req_i.op)
      OpMullo: select = SelLow;
      OpMulhi, OpMulhiu: select = SelHigh;
      OpSad: select = SelSad;
      default: select = SelDirect;
    endcase
  end

  assign signed_high = (req_i.op == OpMulhi);

  sel_e s1_select;
  sel_e s2_select;
  logic s1_signed_high;
  logic s2_signed_high;

  always_ff @(posedge clk) begin
    s1_select      <= select;
    s2_select      <= s1_select;
    s1_signed_high <= signed_high;
    s2_signed_high <= s1_signed_high;
  end

  lanes_t result;

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    word_t a;
    word_t b;
    word_t c;

    assign a = req_i.a[lane];
    assign b = req_i.b[lane];
    assign c = req_i.c[lane];

    // Stage 1: single-cycle operations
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

    for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_avg
      logic [8:0] byte_sum;
      assign byte_sum = {1'b0, a[8*byte_index+:8]} + {1'b0, b[8*byte_index+:8]} + 9'd1;
      assign average[8*byte_index+:8] = 8'(byte_sum >> 1);
    end

    always_comb begin
      unique case (req_i.op)
        OpAdd: direct = sum;
        OpSub: direct = difference;
        OpAnd: direct = a & b;
        OpOr: direct = a | b;
        OpXor: direct = a ^ b;
        OpShl: direct = a << b[4:0];
        OpShr: direct = a >> b[4:0];
        OpSra: direct = word_t'($signed(a) >>> b[4:0]);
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

    // Stage 1: partial products and byte differences
    logic [31:0] product_ll;
    logic [31:0] product_lh;
    logic [31:0] product_hl;
    logic [31:0] product_hh;
    word_t signed_fix;
    logic [3:0][7:0] byte_diff;

    assign product_ll = a[15:0] * b[15:0];
    assign product_lh = a[15:0] * b[31:16];
    assign product_hl = a[31:16] * b[15:0];
    assign product_hh = a[31:16] * b[31:16];
    assign signed_fix = (a[31] ? b : '0) + (b[31] ? a : '0);

    for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_sad
      logic [7:0] a_byte;
      logic [7:0] b_byte;
      assign a_byte = a[8*byte_index+:8];
      assign b_byte = b[8*byte_index+:8];
      assign byte_diff[byte_index] = (a_byte > b_byte) ? (a_byte - b_byte) : (b_byte - a_byte);
    end

    word_t s1_direct;
    word_t s1_c;
    word_t s1_signed_fix;
    logic [31:0] s1_ll;
    logic [31:0] s1_lh;
    logic [31:0] s1_hl;
    logic [31:0] s1_hh;
    logic [3:0][7:0] s1_byte_diff;

    always_ff @(posedge clk) begin
      s1_direct     <= direct;
      s1_c          <= c;
      s1_signed_fix <= signed_fix;
      s1_ll         <= product_ll;
      s1_lh         <= product_lh;
      s1_hl         <= product_hl;
      s1_hh         <= product_hh;
      s1_byte_diff  <= byte_diff;
    end

    // Stage 2: partial-product sums and SAD accumulate
    logic [33:0] low_sum;
    word_t high_sum;
    word_t sad_sum;

    assign low_sum = 34'(s1_ll) + {2'b0, s1_lh[15:0], 16'b0} + {2'b0, s1_hl[15:0], 16'b0};
    assign high_sum = s1_hh + 32'(s1_lh[31:16]) + 32'(s1_hl[31:16]);
    assign sad_sum = s1_c + 32'(s1_byte_diff[0]) + 32'(s1_byte_diff[1]) +
        32'(s1_byte_diff[2]) + 32'(s1_byte_diff[3]);

    word_t s2_direct;
    word_t s2_low;
    logic [1:0] s2_carry;
    word_t s2_high;
    word_t s2_signed_fix;

    always_ff @(posedge clk) begin
      s2_direct     <= (s1_select == SelSad) ? sad_sum : s1_direct;
      s2_low        <= low_sum[31:0];
      s2_carry      <= low_sum[33:32];
      s2_high       <= high_sum;
      s2_signed_fix <= s1_signed_fix;
    end

    // Stage 3: high word and result select
    word_t high_word;

    assign high_word = s2_high + 32'(s2_carry) - (s2_signed_high ? s2_signed_fix : '0);

    always_ff @(posedge clk) begin
      unique case (s2_select)
        SelLow:  result[lane] <= s2_low;
        SelHigh: result[lane] <= high_word;
        default: result[lane] <= s2_direct;
      endcase
    end
  end

  gsc_exec_tag #(
      .Depth(IntLatency)
  ) u_tag (
      .clk,
      .rst_ni,
      .req_i,
      .data_i(result),
      .wb_o
  );

endmodule
