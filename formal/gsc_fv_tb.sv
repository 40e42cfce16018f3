// Random run of one formal wrapper (FV_TOP), so that its assertions also run
// in the simulator
module gsc_fv_tb;

  localparam int unsigned ChoiceBits = 512;
  localparam int unsigned Words = ChoiceBits / 32;

  logic                  clk = 1'b0;
  logic                  rst_ni = 1'b0;
  logic [ChoiceBits-1:0] choice = '0;

  `FV_TOP #(
      .ChoiceBits(ChoiceBits)
  ) u_fv (
      .clk     (clk),
      .rst_ni  (rst_ni),
      .choice_i(choice)
  );

  always #5 clk = ~clk;

  // Each run thins the choice bits by a random amount, so that rare events
  // (a flush, a kill) and long waits both occur
  int unsigned runs = 40;
  int unsigned cycles = 2000;
  int unsigned seed = 1;
  int unsigned density;
  string       replay;
  int          replay_file;

  initial begin
    void'($value$plusargs("runs=%d", runs));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // A counterexample's choice bits, one hex line per cycle after reset
    if ($value$plusargs("replay=%s", replay)) begin
      replay_file = $fopen(replay, "r");
      if (replay_file == 0) $fatal(1, "cannot open %s", replay);
      repeat (2) @(negedge clk);
      rst_ni = 1'b1;
      while ($fscanf(replay_file, "%h", choice) == 1) @(negedge clk);
      $display("replay of %s ended, no assertion failed", replay);
      $finish;
    end

    for (int run = 0; run < runs; run++) begin
      rst_ni  = 1'b0;
      choice  = '0;
      density = $urandom_range(0, 3);
      repeat (2) @(negedge clk);
      rst_ni = 1'b1;

      for (int cycle = 0; cycle < cycles; cycle++) begin
        for (int word = 0; word < Words; word++) begin
          logic [31:0] bits;
          bits = $urandom();
          for (int thin = 0; thin < density; thin++) bits &= $urandom() | $urandom();
          choice[word*32+:32] = bits;
        end
        @(negedge clk);
      end
    end

    $display("%0d runs of %0d cycles, no assertion failed", runs, cycles);
    $finish;
  end

endmodule
