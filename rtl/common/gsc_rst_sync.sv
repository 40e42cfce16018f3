// Reset synchronizer, two-flop release
module gsc_rst_sync (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no
);

  // The last stage is the reset of the logic behind it, which is the point
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] stages;
  /* verilator lint_on SYNCASYNCNET */

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) stages <= '0;
    else stages <= {stages[0], 1'b1};
  end

  assign rst_no = stages[1];

endmodule
