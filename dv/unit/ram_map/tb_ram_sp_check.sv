// Random traffic on one single-port RAM shape against a plain array
module tb_ram_sp_check #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32,
    parameter int unsigned Seed = 1,
    parameter int unsigned Cycles = 20000,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  logic                       req;
  logic                       we;
  logic        [AddrBits-1:0] addr;
  logic        [   Width-1:0] wdata;
  logic        [   Width-1:0] rdata;

  logic        [   Width-1:0] model      [Depth];
  bit                         written    [Depth];
  bit                         check_next;
  logic        [   Width-1:0] expected;
  int unsigned                state;

  gsc_ram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk    (clk),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  function automatic int unsigned next_random();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  // Stimulus and check
  initial begin
    state = Seed;
    done = 1'b0;
    passed = 0;
    failed = 0;
    check_next = 1'b0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    repeat (Cycles) begin
      @(negedge clk);
      if (check_next) begin
        if (rdata === expected) passed++;
        else begin
          failed++;
          if (failed < 5)
            $display("sp %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected);
        end
      end
      check_next = 1'b0;

      req = (next_random() % 4) != 0;
      we = next_random() [0];
      addr = AddrBits'(next_random() % Depth);
      for (int word = 0; word < (Width + 31) / 32; word++)
      wdata = Width'({wdata, 32'(next_random())});

      if (req && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (req && written[addr]) begin
        expected   = model[addr];
        check_next = 1'b1;
      end
    end
    @(negedge clk);
    if (check_next) begin
      if (rdata === expected) passed++;
      else failed++;
    end
    req  = 1'b0;
    done = 1'b1;
  end

endmodule
