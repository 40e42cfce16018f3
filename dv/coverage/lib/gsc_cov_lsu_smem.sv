// Cover points of shared-memory bank conflicts and broadcasts
module gsc_cov_lsu_smem #(
    parameter int unsigned GroupLanes = 32
) (
    input logic                        clk,
    input logic                        rst_ni,
    input logic                        access,
    input logic                        store,
    input logic [GroupLanes-1:0]       served,
    input logic [GroupLanes-1:0][13:0] word
);

  // Passes of one instruction that each serve a single lane. Thirty-two of
  // them in a row can only come from 32 lanes on one bank and distinct rows.
  logic [5:0] single_passes;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) single_passes <= '0;
    else if (!access) single_passes <= '0;
    else if ($countones(served) == 1) single_passes <= single_passes + 6'd1;
  end

  logic shared_word;

  always_comb begin
    shared_word = 1'b0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      for (int other = 0; other < lane; other++) begin
        if (served[lane] && served[other] && word[lane] == word[other]) shared_word = 1'b1;
      end
    end
  end

  smem_conflict_32way :
  cover property (@(posedge clk) disable iff (!rst_ni) single_passes == 6'd32);
  smem_broadcast :
  cover property (@(posedge clk) disable iff (!rst_ni) access && !store && shared_word);

endmodule
