// Ordered-path counters, printed at the end of a run with +coll_probe
module gsc_ord_probe #(
    parameter int unsigned NumSlices = 4,
    parameter int unsigned Slots = 32
) (
    input logic                              clk,
    input logic                              rst_ni,
    input logic [NumSlices-1:0][Slots-1:0] ready_i,
    input logic                              lsu_ready_i,
    input logic                              grant_i
);

  typedef longint unsigned count_t;

  count_t cycles;
  count_t requested;
  count_t grants;
  count_t lsu_blocked;
  count_t ready_sum;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles <= 0;
      requested <= 0;
      grants <= 0;
      lsu_blocked <= 0;
      ready_sum <= 0;
    end else begin
      cycles <= cycles + 1;
      grants <= grants + count_t'(grant_i);
      ready_sum <= ready_sum + count_t'($countones(ready_i));
      if (ready_i != '0) begin
        requested <= requested + 1;
        if (!lsu_ready_i) lsu_blocked <= lsu_blocked + 1;
      end
    end
  end

  final begin
    if ($test$plusargs("coll_probe") && cycles != 0) begin
      $display("ord_probe: %0d cycles, %0d with a request, %0d grants, %0d with the LSU not ready, mean requests %0.2f",
               cycles, requested, grants, lsu_blocked, real'(ready_sum) / real'(cycles));
    end
  end

endmodule

bind gsc_gang_arb gsc_ord_probe #(
    .NumSlices($size(ord_req_i)),
    .Slots    ($bits(ord_req_i[0].ready))
) u_ord_probe (
    .clk        (clk),
    .rst_ni     (rst_ni),
    .ready_i    ({ord_req_i[3].ready, ord_req_i[2].ready, ord_req_i[1].ready, ord_req_i[0].ready}),
    .lsu_ready_i(lsu_ready_i),
    .grant_i    (grant_any)
);
