// Decoder test: every opcode and operand form against its own ISA table
module tb_decode_instr;

  import gsc_pkg::*;

  // Operand B: none, register or immediate by imm_b, always the register
  typedef enum int {
    BNone,
    BRegOrImm,
    BReg
  } b_kind_e;

  typedef struct {
    int      code;
    string   name;
    pipe_e   pipe;
    bit      writes;
    bit      src_a;
    b_kind_e src_b;
    bit      src_c;
  } row_t;

  row_t table_rows[$];

  function automatic void add(int code, string name, pipe_e pipe, bit writes, bit src_a,
                              b_kind_e src_b, bit src_c);
    row_t row;
    row.code   = code;
    row.name   = name;
    row.pipe   = pipe;
    row.writes = writes;
    row.src_a  = src_a;
    row.src_b  = src_b;
    row.src_c  = src_c;
    table_rows.push_back(row);
  endfunction

  // Opcode table
  initial begin
    add('h00, "NOP", PipeInt, 0, 0, BNone, 0);
    add('h01, "ADD", PipeInt, 1, 1, BRegOrImm, 0);
    add('h02, "SUB", PipeInt, 1, 1, BRegOrImm, 0);
    add('h03, "AND", PipeInt, 1, 1, BRegOrImm, 0);
    add('h04, "OR", PipeInt, 1, 1, BRegOrImm, 0);
    add('h05, "XOR", PipeInt, 1, 1, BRegOrImm, 0);
    add('h06, "SHL", PipeInt, 1, 1, BRegOrImm, 0);
    add('h07, "SHR", PipeInt, 1, 1, BRegOrImm, 0);
    add('h08, "SRA", PipeInt, 1, 1, BRegOrImm, 0);
    add('h09, "MIN", PipeInt, 1, 1, BRegOrImm, 0);
    add('h0a, "MAX", PipeInt, 1, 1, BRegOrImm, 0);
    add('h0b, "MINU", PipeInt, 1, 1, BRegOrImm, 0);
    add('h0c, "MAXU", PipeInt, 1, 1, BRegOrImm, 0);
    add('h0d, "SETEQ", PipeInt, 1, 1, BRegOrImm, 0);
    add('h0e, "SETNE", PipeInt, 1, 1, BRegOrImm, 0);
    add('h0f, "SETLT", PipeInt, 1, 1, BRegOrImm, 0);
    add('h10, "SETLE", PipeInt, 1, 1, BRegOrImm, 0);
    add('h11, "SETLTU", PipeInt, 1, 1, BRegOrImm, 0);
    add('h12, "SETLEU", PipeInt, 1, 1, BRegOrImm, 0);
    add('h13, "SEL", PipeInt, 1, 1, BRegOrImm, 1);
    add('h14, "MULLO", PipeInt, 1, 1, BRegOrImm, 0);
    add('h15, "MULHI", PipeInt, 1, 1, BRegOrImm, 0);
    add('h16, "MULHIU", PipeInt, 1, 1, BRegOrImm, 0);
    add('h17, "SAD", PipeInt, 1, 1, BRegOrImm, 1);
    add('h18, "AVG", PipeInt, 1, 1, BRegOrImm, 0);
    add('h19, "MOVI", PipeInt, 1, 0, BNone, 0);
    add('h1a, "S2R", PipeInt, 1, 0, BNone, 0);

    add('h20, "FFMA", PipeFma, 1, 1, BRegOrImm, 1);
    add('h21, "FADD", PipeFma, 1, 1, BRegOrImm, 0);
    add('h22, "FMUL", PipeFma, 1, 1, BRegOrImm, 0);
    add('h23, "FMIN", PipeFma, 1, 1, BRegOrImm, 0);
    add('h24, "FMAX", PipeFma, 1, 1, BRegOrImm, 0);
    add('h25, "FSETEQ", PipeFma, 1, 1, BRegOrImm, 0);
    add('h26, "FSETLT", PipeFma, 1, 1, BRegOrImm, 0);
    add('h27, "FSETLE", PipeFma, 1, 1, BRegOrImm, 0);
    add('h28, "F2I", PipeFma, 1, 1, BNone, 0);
    add('h29, "F2U", PipeFma, 1, 1, BNone, 0);
    add('h2a, "I2F", PipeFma, 1, 1, BNone, 0);
    add('h2b, "U2F", PipeFma, 1, 1, BNone, 0);
    add('h30, "HFMA2", PipeFma, 1, 1, BRegOrImm, 1);
    add('h31, "HADD2", PipeFma, 1, 1, BRegOrImm, 0);
    add('h32, "HMUL2", PipeFma, 1, 1, BRegOrImm, 0);

    add('h40, "RCP", PipeSfu, 1, 1, BNone, 0);
    add('h41, "RSQ", PipeSfu, 1, 1, BNone, 0);
    add('h42, "EX2", PipeSfu, 1, 1, BNone, 0);
    add('h43, "LG2", PipeSfu, 1, 1, BNone, 0);

    add('h50, "LDG", PipeMem, 1, 1, BNone, 0);
    add('h51, "STG", PipeMem, 0, 1, BReg, 0);
    add('h52, "LDS", PipeMem, 1, 1, BNone, 0);
    add('h53, "STS", PipeMem, 0, 1, BReg, 0);
    add('h54, "SHFL.IDX", PipeMem, 1, 1, BRegOrImm, 0);
    add('h55, "SHFL.UP", PipeMem, 1, 1, BRegOrImm, 0);
    add('h56, "SHFL.DOWN", PipeMem, 1, 1, BRegOrImm, 0);
    add('h57, "SHFL.XOR", PipeMem, 1, 1, BRegOrImm, 0);

    add('h60, "BRA", PipeCtrl, 0, 1, BNone, 0);
    add('h61, "BAR", PipeMem, 0, 0, BNone, 0);
    add('h62, "EXIT", PipeCtrl, 0, 0, BNone, 0);
  end

  logic [63:0] instr;
  dec_t dec;
  int passed;
  int failed;

  gsc_decode_instr dut (
      .instr_i(instr),
      .dec_o  (dec)
  );

  function automatic logic [63:0] encode(bit imm_b, int code, logic [5:0] rd, logic [5:0] ra,
                                         logic [5:0] rb, logic [5:0] rc, logic [31:0] imm);
    return {imm_b, 7'(code), rd, ra, rb, rc, imm};
  endfunction

  task automatic check(string what, bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $display("FAIL %s instr=%016h dec=%p", what, instr, dec);
    end
  endtask

  task automatic check_row(row_t row);
    bit imm_b;
    logic [5:0] rd, ra, rb, rc;
    logic [31:0] imm;
    bit expect_invalid;
    bit expect_use_a;
    bit expect_use_b;
    bit expect_imm_b;

    for (int trial = 0; trial < 64; trial++) begin
      imm_b = trial[0];
      rd = 6'($urandom);
      ra = 6'($urandom);
      rb = 6'($urandom);
      rc = 6'($urandom);
      imm = $urandom;
      if (trial < 8) imm = 32'(trial);
      if (row.name == "BRA") rb[5:4] = 2'(trial >> 1);
      instr = encode(imm_b, row.code, rd, ra, rb, rc, imm);
      #1;

      expect_invalid = (row.name == "BRA" && rb[5:4] == 2'd3) || (row.name == "S2R" && imm > 3);
      check({row.name, " invalid"}, dec.invalid == expect_invalid);
      if (expect_invalid) begin
        check({row.name, " invalid has no effects"},
              !dec.wr_rd && !dec.use_ra && !dec.use_rb && !dec.use_rc);
        continue;
      end

      expect_use_a = row.src_a;
      if (row.name == "BRA") expect_use_a = (rb[5:4] != 2'd0);
      expect_use_b = (row.src_b == BReg) || (row.src_b == BRegOrImm && !imm_b);
      expect_imm_b = (row.src_b == BRegOrImm && imm_b) || row.name == "MOVI";

      check({row.name, " op"}, int'(dec.op) == row.code);
      check({row.name, " pipe"}, dec.pipe == row.pipe);
      check({row.name, " wr_rd"}, dec.wr_rd == row.writes);
      check({row.name, " use_ra"}, dec.use_ra == expect_use_a);
      check({row.name, " use_rb"}, dec.use_rb == expect_use_b);
      check({row.name, " use_rc"}, dec.use_rc == row.src_c);
      check({row.name, " imm_b"}, dec.imm_b == expect_imm_b);
      check({row.name, " fields"},
            dec.rd == rd && dec.ra == ra && dec.rb == rb && dec.rc == rc && dec.imm == imm);
    end
  endtask

  initial begin
    bit known[128];
    passed = 0;
    failed = 0;
    void'($urandom(32'd20261));
    #1;

    foreach (table_rows[i]) begin
      known[table_rows[i].code] = 1'b1;
      check_row(table_rows[i]);
    end

    // Codes outside the table
    for (int code = 0; code < 128; code++) begin
      if (known[code]) continue;
      for (int trial = 0; trial < 4; trial++) begin
        instr = encode(trial[0], code, 6'($urandom), 6'($urandom), 6'($urandom), 6'($urandom),
                       $urandom);
        #1;
        check($sformatf("code %02h invalid", code),
              dec.invalid && !dec.wr_rd && !dec.use_ra && !dec.use_rb && !dec.use_rc);
      end
    end

    check("table size", table_rows.size() == 57);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "decoder test failed");
    $finish(0);
  end

endmodule
