// SECDED (39,32) decoder
module gsc_secded_dec
  import gsc_pkg::*;
(
    input  code_t       code_i,
    output word_t       data_o,
    output logic        single_o,
    output logic        double_o,
    output logic  [6:0] syndrome_o
);

  logic [6:0] syndrome;
  word_t flip;

  // Syndrome
  always_comb begin
    syndrome = code_i[38:32];
    for (int bit_index = 0; bit_index < WordBits; bit_index++) begin
      if (code_i[bit_index]) syndrome ^= gsc_secded_pkg::DataColumn[bit_index];
    end
  end

  // Correction mask
  always_comb begin
    for (int bit_index = 0; bit_index < WordBits; bit_index++) begin
      flip[bit_index] = (syndrome == gsc_secded_pkg::DataColumn[bit_index]);
    end
  end

  // A unit syndrome is a check-bit error. Any other odd syndrome that matches
  // no column, and every even nonzero one, is uncorrectable.
  logic check_bit_error;
  assign check_bit_error = ($countones(syndrome) == 1);

  assign data_o          = code_i[31:0] ^ flip;
  assign single_o        = (|flip) | check_bit_error;
  assign double_o        = (syndrome != '0) & ~single_o;
  assign syndrome_o      = syndrome;

endmodule
