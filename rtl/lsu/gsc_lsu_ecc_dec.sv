// SECDED check of a RAM row of several words
//
// The corrected data always leaves. The row's record names the lowest word
// with an uncorrectable error if there is one, else the lowest corrected word.
module gsc_lsu_ecc_dec
  import gsc_pkg::*;
#(
    parameter int unsigned Words = 8,
    localparam int unsigned WordIndexBits = (Words > 1) ? $clog2(Words) : 1
) (
    input  logic [        Words-1:0][CodeBits-1:0] code_i,
    output logic [        Words-1:0][WordBits-1:0] data_o,
    output logic                                   single_o,
    output logic                                   double_o,
    output logic [WordIndexBits-1:0]               word_o,
    output logic [              6:0]               syndrome_o
);

  logic [Words-1:0]      word_single;
  logic [Words-1:0]      word_double;
  logic [Words-1:0][6:0] word_syndrome;

  for (genvar word = 0; word < Words; word++) begin : g_word
    gsc_secded_dec u_dec (
        .code_i    (code_i[word]),
        .data_o    (data_o[word]),
        .single_o  (word_single[word]),
        .double_o  (word_double[word]),
        .syndrome_o(word_syndrome[word])
    );
  end

  // Word for the record
  logic [Words-1:0] pick_mask;

  assign single_o  = word_single != '0;
  assign double_o  = word_double != '0;
  assign pick_mask = double_o ? word_double : word_single;

  always_comb begin
    word_o = '0;
    for (int word = Words - 1; word >= 0; word--) begin
      if (pick_mask[word]) word_o = WordIndexBits'(word);
    end
    syndrome_o = word_syndrome[word_o];
  end

endmodule
