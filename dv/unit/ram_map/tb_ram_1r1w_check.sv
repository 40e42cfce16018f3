// Random traffic on one 1R1W RAM shape against a plain array
module tb_ram_1r1w_check #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 64,
    parameter int unsigned Seed = 1,
    parameter int unsigned Cycles = 20000,
    localparam int unsigned AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  logic                       re;
  logic        [AddrBits-1:0] raddr;
  logic        [   Width-1:0] rdata;
  logic                       we;
  logic        [AddrBits-1:0] waddr;
  logic        [   Width-1:0] wdata;

  logic        [   Width-1:0] model      [Depth];
  bit                         written    [Depth];
  bit                         check_next;
  logic        [   Width-1:0] expected;
  int unsigned                state;

  gsc_ram_1r1w #(
      .Depth(Depth),
      .Width(Width)
  ) u_dut (
      .clk    (clk),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata)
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
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;

    repeat (Cycles) begin
      @(negedge clk);
      if (check_next) begin
        if (rdata === expected) passed++;
        else begin
          failed++;
          if (failed < 5)
            $display("1r1w %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected);
        end
      end
      check_next = 1'b0;

      re = next_random() [0];
      we = next_random() [0];
      raddr = AddrBits'(next_random() % Depth);
      waddr = AddrBits'(next_random() % Depth);
      // Aim some reads at the row being written
      if ((next_random() % 8) == 0) raddr = waddr;
      for (int word = 0; word < (Width + 31) / 32; word++)
      wdata = Width'({wdata, 32'(next_random())});

      // A read of the row being written returns the old contents
      if (re && written[raddr]) begin
        expected   = model[raddr];
        check_next = 1'b1;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end
    @(negedge clk);
    if (check_next) begin
      if (rdata === expected) passed++;
      else failed++;
    end
    re   = 1'b0;
    we   = 1'b0;
    done = 1'b1;
  end

endmodule
