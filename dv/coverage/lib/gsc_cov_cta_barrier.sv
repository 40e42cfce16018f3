// Cover points of the CTA barriers
module gsc_cov_cta_barrier
  import gsc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_ni,
    input tcount_t [MaxCtas-1:0] arrivals,
    input tcount_t [MaxCtas-1:0] gone,
    input logic                  start,
    input cta_t                  start_cta,
    input kill_t                 release_bar
);

  logic [MaxCtas-1:0] in_use;
  logic [MaxCtas-1:0] exited_q;

  always_comb begin
    for (int c = 0; c < MaxCtas; c++) in_use[c] = arrivals[c] != '0;
  end

  // Threads of the CTA have exited since its start
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      exited_q <= '0;
    end else begin
      for (int c = 0; c < MaxCtas; c++) begin
        if (start && start_cta == cta_t'(c)) exited_q[c] <= 1'b0;
        else if (gone[c] != '0) exited_q[c] <= 1'b1;
      end
    end
  end

  barriers_16_in_use :
  cover property (@(posedge clk) disable iff (!rst_ni) &in_use);
  barrier_with_exits :
  cover property (@(posedge clk) disable iff (!rst_ni)
                                      release_bar.valid && exited_q[release_bar.cta]);

endmodule
