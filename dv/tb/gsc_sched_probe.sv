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
    input logic      stall_i,
    input logic      stall_collector_i,
    input logic      memstall_i,
    input logic      hold_i,
    input logic      held_memory_only_i,
    input logic      backlog_i,
    input logic      throttle_i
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
  count_t memstalls;
  count_t held_stalls;
  count_t held_other;
  count_t held_no_backlog;
  count_t held_claim;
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
      memstalls <= 0;
      held_stalls <= 0;
      held_other <= 0;
      held_no_backlog <= 0;
      held_claim <= 0;
      for (int slot = 0; slot < Slots; slot++) wait_q[slot] <= 0;
    end else begin
      cycles <= cycles + 1;
      issues <= issues + count_t'(stage_leaving_i);
      stalls <= stalls + count_t'(stall_i);
      memstalls <= memstalls + count_t'(memstall_i);
      if (stall_i && !stall_collector_i) begin
        held_stalls <= held_stalls + 1;
        if (!throttle_i) held_claim <= held_claim + 1;
        else if (!held_memory_only_i) held_other <= held_other + 1;
        else if (!backlog_i) held_no_backlog <= held_no_backlog + 1;
      end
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
      $display("sched_probe slice %0d: %0d memory stalls, %0d issue cycles with a held head", Slice,
               memstalls, holds);
      $display("sched_probe slice %0d: %0d stalls on held heads, %0d by a claim, %0d with a held head not a load or store, %0d without a backlog",
               Slice, held_stalls, held_claim, held_other, held_no_backlog);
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
    .stall_i        (stall_event),
    .stall_collector_i(stall_collector),
    .memstall_i     (memstall_event),
    .hold_i         (hold_event),
    .held_memory_only_i(held_memory_only),
    .backlog_i      (backlog_i),
    .throttle_i     (ord_throttle)
);
