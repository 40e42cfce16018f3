// Cover points of the gang re-join in the divergence unit
module gsc_cov_diverge
  import gsc_pkg::*;
(
    input logic                                clk,
    input logic                                rst_ni,
    input logic  [MaxSlices-1:0][MaxSlots-1:0] rejoin_req,
    input gang_e [ MaxWarps-1:0]               gang_width
);

  logic rejoin_two;
  logic rejoin_four;

  always_comb begin
    rejoin_two  = 1'b0;
    rejoin_four = 1'b0;
    for (int s = 0; s < MaxSlices; s++) begin
      for (int t = 0; t < MaxSlots; t++) begin
        if (rejoin_req[s][t] && gang_width[warp_id(slice_t'(s), slot_t'(t))] == GangTwo) begin
          rejoin_two = 1'b1;
        end
        if (rejoin_req[s][t] && gang_width[warp_id(slice_t'(s), slot_t'(t))] == GangFour) begin
          rejoin_four = 1'b1;
        end
      end
    end
  end

  // A re-join request is raised only for a gang whose branch has split it
  gang_two_split_rejoined :
  cover property (@(posedge clk) disable iff (!rst_ni) rejoin_two);
  gang_four_split_rejoined :
  cover property (@(posedge clk) disable iff (!rst_ni) rejoin_four);

endmodule
