// The design's SECDED encoder and decoder against the testbench's own code
module tb_secded;

  import gsc_tb_secded_pkg::*;

  localparam int unsigned Words = 200;

  logic [31:0] data;
  logic [38:0] code;
  logic [38:0] code_in;
  logic [31:0] data_out;
  logic single_out;
  logic double_out;
  logic [6:0] syndrome_out;

  gsc_secded_enc u_enc (
      .data_i(data),
      .code_o(code)
  );

  gsc_secded_dec u_dec (
      .code_i(code_in),
      .data_o(data_out),
      .single_o(single_out),
      .double_o(double_out),
      .syndrome_o(syndrome_out)
  );

  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %s", what);
    end
  endfunction

  // One decoder input against the testbench's decode of the same word
  task automatic decode_and_compare(input logic [38:0] word, input string what);
    secded_data_t want_data;
    logic want_single;
    logic want_double;
    secded_check_t want_syndrome;
    code_in = word;
    #1;
    secded_decode(word, want_data, want_single, want_double, want_syndrome);
    check(data_out === want_data && single_out === want_single && double_out === want_double &&
          syndrome_out === want_syndrome,
          $sformatf("%s: code %h gives data %h single %b double %b syndrome %h, expected %h %b %b %h", what,
                    word, data_out, single_out, double_out, syndrome_out, want_data, want_single,
                    want_double, want_syndrome));
  endtask

  // Columns given in the specification
  task automatic test_columns();
    check(secded_column(0) == 7'h07 && secded_column(1) == 7'h0b && secded_column(2) == 7'h0d &&
          secded_column(3) == 7'h0e && secded_column(4) == 7'h13 && secded_column(31) == 7'h62,
          "columns 0 to 4 and 31 of the testbench code");
  endtask

  task automatic test_word(input logic [31:0] value);
    logic [38:0] clean;
    data = value;
    #1;
    clean = secded_encode(value);
    check(code === clean, $sformatf("encode %h gives %h, expected %h", value, code, clean));
    decode_and_compare(clean, "clean");
    check(data_out === value && !single_out && !double_out, $sformatf("clean word %h decodes as itself", value));

    for (int unsigned first = 0; first < SecdedCodeBits; first++) begin
      logic [38:0] one = clean ^ (39'd1 << first);
      decode_and_compare(one, $sformatf("bit %0d", first));
      check(data_out === value && single_out && !double_out && syndrome_out == secded_flip_syndrome(first),
            $sformatf("bit %0d of %h corrected with its column", first, value));
      for (int unsigned second = first + 1; second < SecdedCodeBits; second++) begin
        logic [38:0] two = one ^ (39'd1 << second);
        decode_and_compare(two, $sformatf("bits %0d and %0d", first, second));
        check(!single_out && double_out &&
              syndrome_out == (secded_flip_syndrome(first) ^ secded_flip_syndrome(second)),
              $sformatf("bits %0d and %0d of %h detected", first, second, value));
      end
    end
  endtask

  initial begin
    test_columns();
    test_word(32'h0000_0000);
    test_word(32'hffff_ffff);
    for (int word = 0; word < Words; word++) test_word($urandom());
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "unit-secded failed");
    $finish(0);
  end

endmodule
