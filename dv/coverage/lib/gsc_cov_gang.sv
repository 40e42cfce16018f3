// Cover point of a member leaving its gang
module gsc_cov_gang
  import gsc_pkg::*;
(
    input logic                     clk,
    input logic                     rst_ni,
    input warp_vec_t                joined,
    input gang_e     [MaxWarps-1:0] width
);

  warp_vec_t joined_q;
  gang_e [MaxWarps-1:0] width_q;
  logic member_left;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      joined_q <= '0;
      width_q  <= '{default: GangOne};
    end else begin
      joined_q <= joined;
      width_q  <= width;
    end
  end

  // A member has left when its own joined bit falls while another member of
  // the same gang stays joined, which a kill of the whole CTA never shows.
  always_comb begin
    member_left = 1'b0;
    for (int s = 0; s < MaxSlices; s++) begin
      for (int t = 0; t < MaxSlots; t++) begin
        automatic warp_t own = warp_id(slice_t'(s), slot_t'(t));
        for (int m = 0; m < MaxSlices; m++) begin
          automatic warp_t other = warp_id(slice_t'(m), slot_t'(t));
          automatic logic  same_gang = width_q[own] == GangFour || (m / 2) == (s / 2);
          if (joined_q[own] && !joined[own] && m != s && joined[other] && same_gang) begin
            member_left = 1'b1;
          end
        end
      end
    end
  end

  gang_member_left :
  cover property (@(posedge clk) disable iff (!rst_ni) member_left);

endmodule
