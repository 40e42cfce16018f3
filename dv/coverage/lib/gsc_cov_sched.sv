// Cover points of a slice scheduler's lone pick and lone claim
module gsc_cov_sched (
    input logic clk,
    input logic rst_ni,
    input logic pick_offer,
    input logic gang_load,
    input logic claim,
    input logic starving_ready
);

  lone_pick_beside_gang :
  cover property (@(posedge clk) disable iff (!rst_ni) pick_offer && gang_load);
  stale_lone_claim :
  cover property (@(posedge clk) disable iff (!rst_ni) claim && !starving_ready);

endmodule
