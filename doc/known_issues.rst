Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in CI and is
reported, but does not fail the run (dv/known_failing.txt for unit tests,
dv/tests/known_failing.txt for top-level tests).

Failing tests
-------------

* case:store_scatter@ctas=16: scattered single-word stores from 128 warps
  raise WATCHDOG records in a fault-free run. The records name the store of
  the loop (PC 0x1030), whose warps wait in the instruction buffer, held by
  the ordered-path limit, and a held head counts as waiting for the
  watchdog. The ordered path runs at the LSU's write rate and grants each
  slice one instruction per 112 cycles (2,176 grants in 61,146 cycles). Every
  loop iteration of a warp needs two grants, the store and the branch, so
  with 32 warps per slice an iteration takes about 7,200 cycles, most of it
  held, and the longest wait of a held head is 5,600 to 6,300 cycles. The
  pick order is not the cause: serving starving warps in the order in which
  they started to starve, in place of round robin, gave 5,900 to 6,500
  cycles. The store_scatter figure is measured with 32 warps, which stay
  under the limit.
* Formal proof coll_arb:busy_rewrite (make formal) fails. The collectors'
  busy output is low in the cycle in which a bank commits a scrub rewrite
  (see Design weaknesses).

Missed targets
--------------

* gsc_ifetch does not route clean (make pnr-gsc_ifetch). After global
  routing it meets 400 MHz at the slow corner with 837 ps to spare and has no
  hold violation, but the detailed router leaves 2,260 faults after seven
  rounds. Nearly all are M4 spacing, end-of-line and short faults within
  0.1 um of the edges of its 24 ``fakeregfile_128x64`` macros, most of them
  against the macros' own M4 supply pins, which end 0.048 um inside the edge
  beside the signal pins. Extraction refuses a layout with shorts, so the
  flow stops before its final timing report, and the table of the README
  gives only the fault count. 2,223 of the faults lay at the macros that the
  macro placer had turned to R0 or R180. A second attempt mirrored those
  macros to MX or MY, realigned to the M4 tracks, and left 2,144 faults,
  which had moved with the mirrored macros. A third attempt at 30% core
  utilization still had 1,622 faults after four rounds and was stopped. The
  gsc_regfile layout, whose macros are ``fakeram7`` shapes, routes with no
  fault, so we take the cause to be the pin access of the ``fakeregfile``
  macro at a 2 um halo rather than the RTL. The routed netlist with the
  faults is still proven equal to the RTL.
* gsc_lsu has no finished layout (make pnr-gsc_lsu). Its one attempt was
  stopped in global routing after 35 minutes, where the first routes were
  short of tracks on 70,595 of the grid's edges. The unit has 284 macros,
  and the macro placer left 136,363 um2 of rows for 45,905 um2 of cells.
  After detailed placement, 4,127 endpoints failed setup at the slow corner.
  The worst path ran from the input port ``ord_i[2554]`` to
  ``u_input.dispatch_fault_lanes[2]`` (-820 ps, of which 500 ps is the
  input delay), and the worst register path from ``u_smem.instr[1699]`` to
  ``u_smem.err_o[15]`` (-638 ps, about 30 cells and buffers from the shared
  memory's held instruction to its error record). Repair during the clock
  tree step brought this to 36 failing endpoints and -29 ps, with
  ``u_input.buffer_valid`` to ``u_input.dispatch[1375]`` at -2 ps as the
  worst register path, but left 7,964 endpoints counted as missing hold at
  the fast corner. These figures come from the flow's reports of those
  steps, before routing, and we have not checked how much of the two paths
  is wire between the macros.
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
  registers and has no path among the worst 20,000 endpoints. Place and
  route has not been run.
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
  counts at zero, so only its directed case runs with the ordered-path
  limit. That case holds one slice for 50 cycles, shorter than the 64-cycle
  starvation claim, and no unit test checks a gang's claim of its member
  slices.
* The collector's busy output feeds the core's idle bit, STATUS.quiesced
  and the local reset's wait for idle. Only one directed case of the
  collector testbench checks it around a scrub with the collector otherwise
  empty, and no system test reads the idle bit or quiesces while a scrub is
  queued.

Features not built
------------------

* The formal properties run in Verilator only (make formal-sim), not yet in
  the team's simulator.
* The unit layouts (make pnr) take slice 0 of the four units that the
  two-slice build has once per slice (gsc_sched, gsc_collector, gsc_regfile
  and gsc_exec). Slice 1 differs only in constants, such as its slice number
  in warp numbers and grant masks, and has not been laid out. No layout of
  the whole two-slice build or of the full build has been run, so the paths
  between units are timed only by synthesis, against the 500 ps port delays
  of the unit constraints.
* The Murphi message model does not yet contain the drop of a killed CTA's
  held store, which retires it from the write table as if answered.
* Corrected-error scrubbing of the I-cache and L1 recovers by invalidating
  the line. An I-cache tag error and data error in the same cycle produce one
  record only.

Design weaknesses
-----------------

* The collector-stall figure of the three-source FMA kernel
  (case:sys_collector, seed 1) is 162 stalls in 72,096 slice issues (0.22%)
  only because the ordered-path limit keeps four collectors of a slice free.
  In 26,700 slice cycles every eligible head was an ordered instruction held
  by the limit (PERF_HOLDS), and counting those cycles as stalls the figure
  would be 37.3%, against 29.2% before the limit. The run takes 42,239
  cycles against 43,406 before. Its tail is bound by the kernel's 768 final
  global stores, which precise mode drains at the AXI write rate (32 writes
  outstanding against a 200-cycle L2, 0.16 stores per cycle). The banks are
  not the bottleneck.
* While four collectors of a slice hold ordered instructions, the other four
  cannot keep up with one three-source FMA per cycle. In the collector
  testbench's spread-register stream with four stores held in collectors,
  stalls rise from 4.4% to 20% of cycles. This was measured once by hand and
  is not part of make unit-collector.
* Branches need the LSU input to be ready on the ordered path, like memory
  instructions, so a warp looping over ALU work waits for a slot behind
  stores during a store burst. The limit only frees collectors for straight
  ALU code.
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
* Under a resolution in every cycle of one slice, parks, initializations and
  re-joins of that slice get through only once per burst (one skid entry).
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
