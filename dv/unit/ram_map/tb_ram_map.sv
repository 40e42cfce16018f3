// Testbench of the ASAP7 RAM mapping at the shapes the core instantiates
module tb_ram_map;

  localparam int NumChecks = 15;

  logic clk = 1'b0;
  logic [NumChecks-1:0] done;
  int passed[NumChecks];
  int failed[NumChecks];

  always #5 clk = ~clk;

  // Single-port shapes: register file bank, shared memory bank, flops
  tb_ram_sp_check #(
      .Depth(256),
      .Width(312),
      .Seed (11)
  ) u_sp_regfile (
      .clk,
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );
  tb_ram_sp_check #(
      .Depth(512),
      .Width(39),
      .Seed (12)
  ) u_sp_smem (
      .clk,
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );
  tb_ram_sp_check #(
      .Depth(32),
      .Width(32),
      .Seed (13)
  ) u_sp_flops (
      .clk,
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );
  tb_ram_sp_check #(
      .Depth(300),
      .Width(100),
      .Seed (14)
  ) u_sp_odd (
      .clk,
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );
  tb_ram_sp_check #(
      .Depth(2048),
      .Width(39),
      .Seed (15)
  ) u_sp_deep (
      .clk,
      .done  (done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );

  // One-read one-write shapes: fetch, L1 line buffer, data, targets, writes
  tb_ram_1r1w_check #(
      .Depth(512),
      .Width(130),
      .Seed (21)
  ) u_rf_ifetch (
      .clk,
      .done  (done[5]),
      .passed(passed[5]),
      .failed(failed[5])
  );
  tb_ram_1r1w_check #(
      .Depth(64),
      .Width(256),
      .Seed (22)
  ) u_rf_linebuf (
      .clk,
      .done  (done[6]),
      .passed(passed[6]),
      .failed(failed[6])
  );
  tb_ram_1r1w_check #(
      .Depth(64),
      .Width(264),
      .Seed (23)
  ) u_rf_data (
      .clk,
      .done  (done[7]),
      .passed(passed[7]),
      .failed(failed[7])
  );
  tb_ram_1r1w_check #(
      .Depth(256),
      .Width(197),
      .Seed (24)
  ) u_rf_targets (
      .clk,
      .done  (done[8]),
      .passed(passed[8]),
      .failed(failed[8])
  );
  tb_ram_1r1w_check #(
      .Depth(64),
      .Width(1152),
      .Seed (25)
  ) u_rf_writes (
      .clk,
      .done  (done[9]),
      .passed(passed[9]),
      .failed(failed[9])
  );
  tb_ram_1r1w_check #(
      .Depth(64),
      .Width(20),
      .Seed (26)
  ) u_rf_flops (
      .clk,
      .done  (done[10]),
      .passed(passed[10]),
      .failed(failed[10])
  );
  tb_ram_1r1w_check #(
      .Depth(100),
      .Width(50),
      .Seed (27)
  ) u_rf_odd (
      .clk,
      .done  (done[11]),
      .passed(passed[11]),
      .failed(failed[11])
  );

  // Divergence table rows of the full and reduced builds, and one LSU return lane
  tb_ram_1r1w_check #(
      .Depth(32),
      .Width(975),
      .Seed (29)
  ) u_rf_diverge (
      .clk,
      .done  (done[12]),
      .passed(passed[12]),
      .failed(failed[12])
  );
  tb_ram_1r1w_check #(
      .Depth(16),
      .Width(975),
      .Seed (31)
  ) u_rf_diverge_reduced (
      .clk,
      .done  (done[13]),
      .passed(passed[13]),
      .failed(failed[13])
  );
  tb_ram_1r1w_check #(
      .Depth(32),
      .Width(39),
      .Seed (37)
  ) u_rf_return_lane (
      .clk,
      .done  (done[14]),
      .passed(passed[14]),
      .failed(failed[14])
  );

  initial begin
    int total_passed;
    int total_failed;

    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int check = 0; check < NumChecks; check++) begin
      total_passed += passed[check];
      total_failed += failed[check];
      // A shape that compared nothing counts as a failure
      if (passed[check] == 0) total_failed++;
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "RAM mapping mismatches");
    $finish;
  end

endmodule
