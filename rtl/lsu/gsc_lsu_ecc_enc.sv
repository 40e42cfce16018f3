// SECDED encoder of a RAM row of several words
module gsc_lsu_ecc_enc
  import gsc_pkg::*;
#(
    parameter int unsigned Words = 8
) (
    input  logic [Words-1:0][WordBits-1:0] data_i,
    output logic [Words-1:0][CodeBits-1:0] code_o
);

  for (genvar word = 0; word < Words; word++) begin : g_word
    gsc_secded_enc u_enc (
        .data_i(data_i[word]),
        .code_o(code_o[word])
    );
  end

endmodule
