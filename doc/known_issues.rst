Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in CI and is
reported, but does not fail the run (dv/known_failing.txt for unit tests,
dv/tests/known_failing.txt for top-level tests).

Failing tests
-------------

* case:sys_collector and case:sys_collector@sbe miss the collector-stall
  target (see Missed targets).
* Formal proof coll_arb:busy_rewrite (make formal) fails. The collectors'
  busy output is low in the cycle in which a bank commits a scrub rewrite
  (see Design weaknesses).

Missed targets
--------------

* The collector-stall figure of the three-source FMA kernel is 3,791
  stalled slice-cycles in 72,096 slice issues (5.26%) against the target of
  5%, in case:sys_collector and case:sys_collector@sbe, seed 1 (make
  test-top). The same run counts 18,358 memory stalls (PERF_MEMSTALLS) and
  790 ordered-path holds (PERF_HOLDS) and takes 42,313 cycles, against
  42,195 cycles before the branch path and the new counter definitions.
  The scheduler probe of that run (gsc_sim with +coll_probe, make
  build-top) splits the stalls into 960 cycles with no free collector,
  1,579 cycles in which a held head was an exit (an exit counts as a stall,
  not a memory stall, even when it waits only for the LSU) and 1,252 cycles
  with held loads or stores while the LSU input had no backlog. By the
  definition used before (no free collector only) the run has 960 stalls
  (1.3%), up from 162, because branches now wait for their grant in
  collectors instead of in the instruction buffer.
* 400 MHz at the slow corner, missed after two rounds of fixes in the RTL.
  make synth gives a worst setup slack of -694 ps on the path report and
  -572 ps on the tool's layout estimate, and make synth-reduced -383 ps and
  -133 ps. Before the second round the full build gave -984 ps and -505 ps;
  the layout estimate of the full build is worse now, because the load
  split added logic to decode, the divergence unit and the load return while
  the fixes shortened the worst paths. The worst paths run from the load
  return's picked slot into its skip mask and finish state (-694 ps, a fan-out
  that the estimate's buffering mostly absorbs), and from the schedulers'
  registered ordered-path limit through the ordered-head claim and the pick
  into decode's warp_busy_o, pc_q and sb_q (-657 ps). The two-slice build's
  worst path is the FMA pipe's second stage. The divergence unit's table
  write stage, the former worst path, now delivers the context load from
  registers and has no path among the worst 20,000 endpoints. The share
  gate is now a register (gate_q), which cuts the path through the
  ordered-head claim, but make synth has not been rerun since. The units
  alone give these worst setup slacks (path report, layout estimate):

  ================================ ================== ==================
  make synth-unit, SYNTH_THREADS=2 before the gate    with the gate
  ================================ ================== ==================
  UNIT=gsc_sched                   -112 ps, +24 ps    -140 ps, +5 ps
  UNIT=gsc_decode                  -531 ps, +4 ps     -927 ps, +29 ps
  ================================ ================== ==================

  Decode's worst path now runs from sched_ord_full_i through the gang hold
  (four_held, pair_held) and the gang pick into warp_busy_o, the path that
  the registered gate leaves in place. The scheduler's runs from ready_i
  into the watchdog record (err_o) before and after. Place and route has
  not been run.
* Cover points of the verification plan: make coverage hits 39 of 42. No
  test fills a register-file write queue (rf_write_queue_full), brings a
  collector's three same-bank operands and a queued scrub of that bank into
  one cycle (same_bank_sources_scrub), or has all 16 barriers holding
  arrivals at once (barriers_16_in_use). dv/coverage/known_missed.txt lists
  them, so make coverage reports them without failing. Lines (99.6%) and
  branches (98.9%) of rtl/ are above the 90% limit.
* Verilator counts no hit on an arm whose statement is a return, so make
  coverage leaves such arms out and cannot see a real miss among them.

Mutant survivors
----------------

No row of the mutant table survives its test. Rows 29 and 31 are waived,
because their changes cannot be seen at the core's ports. The RTL mutants
document gives the argument for each under Results, and the one for row 29
has not been confirmed by an equivalence run.

The unit tests that killed the last two survivors reach their faults only in
directed cases, so the random traffic around them still leaves gaps:

* The issue testbench's random run leaves the slice schedulers' ordered
  counts at zero, so only its directed cases run with a full share. The
  ordered-limit case holds one slice for 50 cycles, shorter than the
  64-cycle starvation claim. The performance-event case keeps two shares
  full for longer, so a gang of two claims there, but no unit test checks
  what a gang's claim does to the lone heads of its member slices.
* The collector's busy output feeds the core's idle bit, STATUS.quiesced
  and the local reset's wait for idle. Only one directed case of the
  collector testbench checks it around a scrub with the collector otherwise
  empty, and no system test reads the idle bit or quiesces while a scrub is
  queued.

Features not built
------------------

* The formal properties run in Verilator only (make formal-sim), not yet in
  the team's simulator.
* Place and route and the equivalence check of the routed netlist have not
  been run.
* The Murphi message model does not yet contain the drop of a killed CTA's
  held store, which retires it from the write table as if answered.
* Corrected-error scrubbing of the I-cache and L1 recovers by invalidating
  the line. An I-cache tag error and data error in the same cycle produce one
  record only.

Design weaknesses
-----------------

* While four collectors of a slice hold ordered instructions, the other four
  cannot keep up with one three-source FMA per cycle. In the collector
  testbench's spread-register stream with four stores held in collectors,
  stalls rise from 4.4% to 20% of cycles. This was measured once by hand and
  is not part of make unit-collector.
* Only ganged groups claim event credits. A lone branch, barrier or exit
  relies on the round robin, which serves it whenever its slice has a
  credit in the cycle of its turn. No test has shown a lone group starving
  for credits, and none looks for it.
* A request that has waited its limit at a table's select stage does not go
  ahead of a queued resolution of its own slot, which keeps the events of a
  warp in order. A pick is then served within 12 cycles, not eight, so the
  bound for 32 pending slots is 384 cycles. The event-input case of the
  divergence testbench saw at most 7 cycles per pick and 113 cycles per
  initialization (make unit-diverge).
* A credit claim ends only when its group is granted or its CTA dies. A
  claimant that stopped requesting for another reason would keep one
  credit reserved in each claimed slice. No such case is known.
* A collector of a dead CTA is freed once its reads in flight have returned,
  up to six cycles after the dead bit rises, not in the same cycle.
* A gang instruction held in the issue stages of its member slices waits
  there until every member slice has a free collector, and the other member
  slices issue nothing meanwhile (seen in the issue testbench when one slice
  is starved of collectors for 400 cycles).
* The exec's FMA stage 1 and INT stage 2 are negative on the path report of
  make synth, which times the operand flops' fan-out without buffers. The
  layout estimate meets every register path of the exec.
* The LSU synthesized alone (make synth-unit UNIT=gsc_lsu) meets 400 MHz on
  the layout estimate with 24 ps to spare, but its path report shows -345 ps.
  The worst paths run from the L1's decision stage into the MSHR it
  allocates (mshr_has_way, mshr_line). The load return's worst path, from its
  picked slot into the memory pass, is at -294 ps.
* A table event of the divergence unit takes five cycles before fetch can use
  the warp again, four more than the flop tables took, and a warp no longer
  fetches another split while its branch resolves. The fifth cycle is the
  registered context load, which the unit needs to meet 400 MHz.
* When two slices find a table ECC error in one cycle, only one record is
  written (an uncorrectable one first). Every uncorrectable error still kills
  its CTA.
* The LSU input takes at most two groups in three cycles, because its buffer
  has two entries and a granted group arrives up to two cycles after ready_o.
  A stream of shuffles reaches 0.664 groups per cycle, against 0.995 with the
  former four entries (LSU testbench).
* The load return completes one instruction per two cycles (read the lane
  RAMs, then write back), so a stream of L1-hit loads reaches about 0.53
  groups per cycle (LSU testbench).
* A split-check load takes one such finish for each set of members that
  become ready together. When all members hit, that is one finish, and a
  stream of split-check L1 hits from gangs of two reaches 0.587 groups per
  cycle (LSU testbench). A gang of four whose members' fills return at
  different times takes four finishes (eight cycles), and no other load
  finishes meanwhile.
* An uncorrectable lane in the return row of a split-check load drops only
  its own member's result, while for any other ganged load it drops the
  whole group's result. The CTA is killed in both cases, so only the
  registers of the killed CTA differ.
* The load return buffers report their SECDED errors with the shared-memory
  classes (SMEM_CORRECTED, SMEM_UNCORRECTED), because there is no class of
  their own.
* A killed CTA's misses that already hold an MSHR still send their reads when
  older writes of the line have completed, possibly after the kill.
* With precise mode off, an AXI error on a load that is not the warp's last
  memory instruction leaves that load's pending bit in decode until the CTA
  is freed, so STATUS.quiesced and the core idle bit stay low until then.
* If the lowest waiting warp of a CTA halts while it waits at the barrier,
  the BARRIER record names the next warp that arrives after the halt. When
  none arrives before the barrier is found stuck, the record's warp, lane and
  pc are zero.
* The interface gives the address of a register-file error record as the
  RAM row, but not how the bank is numbered above it. The design reports
  {bank, row} (0x101 for row 1 of bank 1), and the tests check the low eight
  bits only. The address of a SMEM_UNCORRECTED record is not specified, so
  the tests do not check it.
* A CTA whose warps do not fill its last gang forms smaller gangs for the
  rest (three warps in gangs of four give a gang of two and a lone warp), so
  those threads shuffle within 16 or 8 lanes, not 32.
* The collectors' busy output drops in the cycle in which a bank commits a
  scrub rewrite, two cycles after the scrub command, so the core idle bit
  can rise one cycle before that write lands. Whether a local reset can cut
  such a write off has not been checked.
* case:sys_collector@sbe fails with seed 3 (CI runs seed 1). irq_o rises
  with IRQ_STATUS.overflow set, although only corrected errors were logged,
  whose records are never dropped.
* Lone warps' stores can wait past the watchdog limit behind a stream of
  scattered gang stores. Twelve gangs of four that store eight words per
  lane, each lane to a line of its own, beside 64 lone warps that store after
  60 ALU instructions, raise WATCHDOG records at the lone warps' first store
  (seed 1), because the gang stores keep the ordered path busy for the
  whole stream. store_stream_gang4 runs 16 gangs that store twice, and its
  lone warps reach their stores as the stream ends.
* The bank arbiter's read bound is proved only while the bank's write queue
  is at most half full. Above that, writes go first, and from the code a
  stream of partial writes (each holding the port for a second cycle) can
  take every cycle of the bank for as long as the queue stays over half
  full. Whether the pipes and the LSU can keep a queue that full has not
  been checked.
* The formal proofs cover small configurations and stated environments only:
  two collectors, four slices of two slots with two CTA numbers and one
  placement initialized at a time, and divergence tables of two warp slots
  with eight PCs, no gangs and one event per warp in flight. The proof of
  the divergence table's row contents is bounded at 14 cycles (see the
  Verification document).
* A branch-split gang re-joins only once decode holds no instruction of any
  of its live members, so each re-join can wait for a long-latency result.
  The effect on performance has not been measured.
* A ganged global load with the load-split policy set stops fetch for its
  gang until the LSU's decision, also in imprecise mode, where the gang used
  to run on after address check. A load-split member parks in front of every
  ordered instruction, its own later loads included, and the re-join waits
  until every live member has no pending write left. Only perf_fma measures
  the cost, and the other kernels have not been compared with the policy
  clear.
