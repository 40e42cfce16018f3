// Issue and wait counters of one slice scheduler, printed at the end of a run with +coll_probe
module gsc_sched_probe #(
    parameter int unsigned Slice = 0,
    parameter int unsigned Slots = 32
) (
    input logic      clk,
    input logic      rst_ni,
    input logic      stage_valid_i,
    input logic      stage_leaving_i,
    input logic      lone_any_i,
    input logic      gang_valid_i,
    input logic      coll_free_i,
    input logic      go_i,
    input logic [Slots-1:0] waiting_i,
    input logic      starve_i,
    input logic      hold_i
);

  typedef longint unsigned count_t;

  count_t cycles;
  count_t issues;
  count_t stalls;
  count_t empty;
  count_t gang_wait;
  count_t starve_cycles;
  count_t longest_wait;
  count_t holds;
  logic [31:0] wait_q[Slots];

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      cycles <= 0;
      issues <= 0;
      stalls <= 0;
      empty <= 0;
      gang_wait <= 0;
      starve_cycles <= 0;
      longest_wait <= 0;
      holds <= 0;
      for (int slot = 0; slot < Slots; slot++) wait_q[slot] <= 0;
    end else begin
      cycles <= cycles + 1;
      issues <= issues + count_t'(stage_leaving_i);
      if ((stage_valid_i || lone_any_i || gang_valid_i) && !coll_free_i) stalls <= stalls + 1;
      if (!stage_valid_i && !lone_any_i && !gang_valid_i) empty <= empty + 1;
      if (stage_valid_i && coll_free_i && !go_i) gang_wait <= gang_wait + 1;
      starve_cycles <= starve_cycles + count_t'(starve_i);
      holds <= holds + count_t'(hold_i);
      for (int slot = 0; slot < Slots; slot++) begin
        wait_q[slot] <= waiting_i[slot] ? wait_q[slot] + 1 : 0;
        if (count_t'(wait_q[slot]) > longest_wait) longest_wait <= count_t'(wait_q[slot]);
      end
    end
  end

  final begin
    if ($test$plusargs("coll_probe") && cycles != 0) begin
      $display("sched_probe slice %0d: %0d cycles, %0d issues, %0d stalls, %0d with nothing ready", Slice,
               cycles, issues, stalls, empty);
      $display("sched_probe slice %0d: %0d waiting for another member slice, %0d starving, longest ready wait %0d",
               Slice, gang_wait, starve_cycles, longest_wait);
      $display("sched_probe slice %0d: %0d cycles with only ordered heads, held by the ordered-path share", Slice, holds);
    end
  end

endmodule

bind gsc_sched gsc_sched_probe #(
    .Slice(Slice),
    .Slots($bits(waiting))
) u_sched_probe (
    .clk            (clk),
    .rst_ni         (rst_ni),
    .stage_valid_i  (stage_q.valid),
    .stage_leaving_i(stage_leaving),
    .lone_any_i     (eligible != '0),
    .gang_valid_i   (gang_i.valid),
    .coll_free_i    (coll_free_i),
    .go_i           (go_i),
    .waiting_i      (waiting),
    .starve_i       (starve_o),
    .hold_i         (perf_o.hold)
);
