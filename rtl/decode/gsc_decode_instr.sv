// Instruction word to dec_t
module gsc_decode_instr (
    input  logic          [63:0] instr_i,
    output gsc_pkg::dec_t        dec_o
);

  import gsc_pkg::*;

  instr_t word;
  logic   form_ab;
  logic   form_abc;
  logic   form_a;
  logic   writes;
  pipe_e  pipe;
  logic   known;

  assign word = instr_t'(instr_i);

  // Operand form and pipe
  always_comb begin
    form_ab  = 1'b0;
    form_abc = 1'b0;
    form_a   = 1'b0;
    writes   = 1'b0;
    pipe     = PipeInt;
    known    = 1'b1;

    unique case (word.opcode)
      OpNop: ;
      OpAdd, OpSub, OpAnd, OpOr, OpXor, OpShl, OpShr, OpSra, OpMin, OpMax, OpMinu, OpMaxu, OpSeteq,
          OpSetne, OpSetlt, OpSetle, OpSetltu, OpSetleu, OpMullo, OpMulhi, OpMulhiu, OpAvg: begin
        form_ab = 1'b1;
        writes  = 1'b1;
      end
      OpSel, OpSad: begin
        form_abc = 1'b1;
        writes   = 1'b1;
      end
      OpMovi, OpS2r: writes = 1'b1;

      OpFfma, OpHfma2: begin
        form_abc = 1'b1;
        writes   = 1'b1;
        pipe     = PipeFma;
      end
      OpFadd, OpFmul, OpFmin, OpFmax, OpFseteq, OpFsetlt, OpFsetle, OpHadd2, OpHmul2: begin
        form_ab = 1'b1;
        writes  = 1'b1;
        pipe    = PipeFma;
      end
      OpF2i, OpF2u, OpI2f, OpU2f: begin
        form_a = 1'b1;
        writes = 1'b1;
        pipe   = PipeFma;
      end

      OpRcp, OpRsq, OpEx2, OpLg2: begin
        form_a = 1'b1;
        writes = 1'b1;
        pipe   = PipeSfu;
      end

      OpLdg, OpLds: begin
        form_a = 1'b1;
        writes = 1'b1;
        pipe   = PipeMem;
      end
      OpStg, OpSts: pipe = PipeMem;
      OpShfIdx, OpShfUp, OpShfDn, OpShfXor: begin
        form_ab = 1'b1;
        writes  = 1'b1;
        pipe    = PipeMem;
      end
      OpBar:  pipe = PipeMem;

      OpBra, OpExit: pipe = PipeCtrl;
      default: known = 1'b0;
    endcase
  end

  // Fields
  always_comb begin
    dec_o      = '0;
    dec_o.rd   = word.rd;
    dec_o.ra   = word.ra;
    dec_o.rb   = word.rb;
    dec_o.rc   = word.rc;
    dec_o.imm  = word.imm;
    dec_o.op   = OpNop;
    dec_o.pipe = PipeInt;

    if (known) begin
      dec_o.op     = op_e'(word.opcode);
      dec_o.pipe   = pipe;
      dec_o.wr_rd  = writes;
      dec_o.use_ra = form_a | form_ab | form_abc;
      dec_o.use_rc = form_abc;
      dec_o.imm_b  = (form_ab | form_abc) & word.imm_b;
      dec_o.use_rb = (form_ab | form_abc) & ~word.imm_b;

      // Store data and offset
      if (word.opcode == OpStg || word.opcode == OpSts) begin
        dec_o.use_ra = 1'b1;
        dec_o.use_rb = 1'b1;
      end

      // MOVI immediate on B
      if (word.opcode == OpMovi) dec_o.imm_b = 1'b1;

      if (word.opcode == OpBra) dec_o.use_ra = (cond_e'(word.rb[5:4]) != CondAlways);
    end

    dec_o.invalid = ~known
                  | (word.opcode == OpBra && word.rb[5:4] == 2'd3)
                  | (word.opcode == OpS2r && word.imm > 32'd3);

    if (dec_o.invalid) begin
      dec_o.op     = OpNop;
      dec_o.pipe   = PipeInt;
      dec_o.wr_rd  = 1'b0;
      dec_o.use_ra = 1'b0;
      dec_o.use_rb = 1'b0;
      dec_o.use_rc = 1'b0;
      dec_o.imm_b  = 1'b0;
    end
  end

endmodule
