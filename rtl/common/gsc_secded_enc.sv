// SECDED (39,32) encoder, Hsiao code
module gsc_secded_enc
  import gsc_pkg::*;
(
    input  word_t data_i,
    output code_t code_o
);

  logic [6:0] check;

  // Check bits
  always_comb begin
    check = '0;
    for (int bit_index = 0; bit_index < WordBits; bit_index++) begin
      if (data_i[bit_index]) check ^= gsc_secded_pkg::DataColumn[bit_index];
    end
  end

  assign code_o = {check, data_i};

endmodule
