// Testbench (39,32) Hsiao code, written from the interface specification
package gsc_tb_secded_pkg;

  localparam int unsigned SecdedDataBits = 32;
  localparam int unsigned SecdedCheckBits = 7;
  localparam int unsigned SecdedCodeBits = SecdedDataBits + SecdedCheckBits;

  typedef logic [SecdedDataBits-1:0] secded_data_t;
  typedef logic [SecdedCheckBits-1:0] secded_check_t;
  typedef logic [SecdedCodeBits-1:0] secded_code_t;

  // Column of data bit i: the i-th seven-bit value of weight three, ascending
  function automatic secded_check_t secded_column(input int unsigned data_bit);
    int unsigned found = 0;
    for (int unsigned value = 0; value < (1 << SecdedCheckBits); value++) begin
      if ($countones(value) == 3) begin
        if (found == data_bit) return secded_check_t'(value);
        found++;
      end
    end
    return '0;
  endfunction

  function automatic secded_check_t secded_check(input secded_data_t data);
    secded_check_t check = '0;
    for (int unsigned bit_index = 0; bit_index < SecdedDataBits; bit_index++) begin
      if (data[bit_index]) check ^= secded_column(bit_index);
    end
    return check;
  endfunction

  // Data in bits 31:0, check bits in bits 38:32
  function automatic secded_code_t secded_encode(input secded_data_t data);
    return {secded_check(data), data};
  endfunction

  function automatic secded_check_t secded_syndrome(input secded_code_t code);
    return code[SecdedCodeBits-1:SecdedDataBits] ^ secded_check(code[SecdedDataBits-1:0]);
  endfunction

  // Syndrome of one flipped codeword bit (0 to 38)
  function automatic secded_check_t secded_flip_syndrome(input int unsigned code_bit);
    if (code_bit < SecdedDataBits) return secded_column(code_bit);
    return secded_check_t'(1 << (code_bit - SecdedDataBits));
  endfunction

  // A syndrome of weight one is a check bit, a column is a data bit, and any
  // other nonzero syndrome is uncorrectable
  function automatic void secded_decode(input secded_code_t code, output secded_data_t data,
                                        output logic single_bit, output logic double_bit,
                                        output secded_check_t syndrome);
    data = code[SecdedDataBits-1:0];
    syndrome = secded_syndrome(code);
    single_bit = $countones(syndrome) == 1;
    for (int unsigned bit_index = 0; bit_index < SecdedDataBits; bit_index++) begin
      if (syndrome == secded_column(bit_index)) begin
        data[bit_index] = ~data[bit_index];
        single_bit = 1'b1;
      end
    end
    double_bit = syndrome != '0 && !single_bit;
  endfunction

endpackage
