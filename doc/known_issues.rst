Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in CI and is
reported, but does not fail the run (dv/known_failing.txt for unit tests,
dv/tests/known_failing.txt for top-level tests).

Failing tests
-------------

* table_sbe and table_dbe (seed 1) give the PC after the branch in a split
  and merge table record, not the branch whose event read the row. The row of the warp in slot 2 of slice 1 is
  flipped when it issues the SUB at 0x1060, and the next event is the
  branch at 0x1068 (reconvergence 0x1070). Both records (TABLE_CORRECTED at
  cycle 9639, TABLE_PARITY at cycle 8331) carry pc 0x1070, and every other
  field is as expected.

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
* 400 MHz at the slow corner, met by the two-slice build on the layout
  estimate and missed by the full build. On this revision make synth gives a
  worst setup slack of -656 ps on the path report and -130 ps on the tool's
  layout estimate (2,308,054 cells), and make synth-reduced -715 ps and
  +141 ps (1,142,912 cells). Before this revision's fixes they gave
  -1,099 ps and -276 ps, and -964 ps and -44 ps. The estimate's latest path
  in the full build runs from decode's buffer heads through a slice
  scheduler's ready warps into its watchdog record (err_o), which finds the
  lowest overdue slot, selects its head's PC and CTA and checks whether this
  cycle's pick loads it. The worst groups of the path report are the I-cache
  tag write from the registered fill way into the 128 tag entries (-656 ps,
  and -715 ps in the two-slice build, a fan-out that the estimate buffers),
  the gang table into fetch's in-flight flags (-362 ps), the L1's decision
  into the load return's pending counts (-356 ps) and target row flops
  (-313 ps), the watchdog record (-333 ps) and decode's buffer heads into
  warp_busy_o (-248 ps) and the scoreboard (-207 ps). In the two-slice build
  the AXI write ready into the write table follows (-226 ps).
* Verilator counts no hit on an arm whose statement is a return, so make
  coverage leaves such arms out and cannot see a real miss among them.

Mutant survivors
----------------

No row of the mutant table survives its test. Row 31 is waived, because its
change cannot be seen at the core's ports, and the RTL mutants document gives
the argument under Results. Row 29 is proved equivalent in every run of make
mutants.

The unit tests that killed the last two survivors reach their faults only in
directed cases, so the random traffic around them still leaves gaps:

* The issue testbench's random run leaves the slice schedulers' ordered
  counts at zero, so only its directed cases run with a full share. The
  ordered-limit case holds one slice for 50 cycles, shorter than the
  64-cycle starvation claim. The performance-event case keeps two shares
  full for longer, so a gang of two claims there, but no unit test checks
  what a gang's claim does to the lone heads of its member slices.
* The collector's busy output feeds the core's idle bit, STATUS.quiesced
  and the local reset's wait for idle. The collector testbench checks it
  through the held and rewrite cycles of every scrub. quiesce_scrub_reset
  quiesces as soon as ERR_COUNT0 shows the first correction of its planted
  errors, but it cannot see from the ports whether that scrub is still
  queued, and no system test reads the idle bit.

Features not built
------------------

* The gate-level runs (make gls) take the synthesized netlist of the
  two-slice build without timing, not a routed one. The netlist keeps no
  observation points, so the case test there compares status, records,
  irq_o, memory and PERF_LANES with the model, but not registers or retired
  counts per thread. Kernels with a performance figure and kernels that
  fault do not run on it, and sys_fma_simd does not fit the two-slice
  build. The four-state run from X launches one CTA of EXIT instructions and
  otherwise keeps the ports idle, so unknown values under heavier traffic
  are checked only in two states, from a random start.
* The unit layouts (make pnr) take slice 0 of the four units that the
  two-slice build has once per slice (gsc_sched, gsc_collector, gsc_regfile
  and gsc_exec). Slice 1 differs only in constants, such as its slice number
  in warp numbers and grant masks, and has not been laid out. No layout of
  the whole two-slice build or of the full build has been run, so the paths
  between units are timed only by synthesis, against the 500 ps port delays
  of the unit constraints.
* Corrected-error scrubbing of the I-cache and L1 recovers by invalidating
  the line.
* No system test raises an I-cache tag and data error in one cycle, which
  the I-cache testbench covers.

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
* The LSU input's shared-memory range test is formed from the operands
  (one three-input sum of the low 17 bits and a carry-free zero test of the
  upper 15 bits), not from the address sum. The unit and top-level tests
  only issue shared accesses whose operand and offset stay far below 2^17,
  so no test runs the upper-bit test or a sum that wraps past 2^32. The
  function was compared with the add-and-compare by a SAT proof of a miter,
  which is not part of make formal.
* The collectors' and decode's registered dead bits rely on gsc_cta raising
  a dead bit in the cycle of its kill, and a CTA slot being placed again only
  once nothing of it is left in the slice. Assertions in both units check
  this in every simulation. The collector testbench modelled the dead bit a
  cycle after the kill and now raises it with the kill, as gsc_cta does.
* A gang instruction held in the issue stages of its member slices waits
  there until every member slice has a free collector, and the other member
  slices issue nothing meanwhile (seen in the issue testbench when one slice
  is starved of collectors for 400 cycles).
* The exec's FMA stage 1 and INT stage 2 are negative on the path report of
  make synth, which times the operand flops' fan-out without buffers. The
  layout estimate meets every register path of the exec. Synthesized alone
  (make synth-unit UNIT=gsc_exec), the exec meets the estimate with 62 ps to
  spare and shows -319 ps on the path report, from the FMA operand ports
  into the stage 1 partial products, whose final adder synthesis builds as a
  ripple chain to save area. The unit alone sees its inputs 500 ps after the
  clock. Its worst register paths are the FMA stage 3 (-111 ps) and stage 2
  (-92 ps).
* The LSU synthesized alone (make synth-unit UNIT=gsc_lsu) meets 400 MHz on
  the layout estimate with 4 ps to spare, but its path report shows -543 ps.
  The worst paths run in the LSU input, from the ordered-path port into the
  dispatch register, and in the load return, from its picked slot into its
  skip mask (-440 ps). No L1 path fails there. Shared memory's worst paths
  run from a bank's read register through the scrub's corrected rewrite into
  the macro write data (-149 ps) and into the macro address (-132 ps).
* A table event of the divergence unit takes five cycles before fetch can use
  the warp again, four more than the flop tables took, and a warp no longer
  fetches another split while its branch resolves. The fifth cycle is the
  registered context load, which the unit needs to meet 400 MHz.
* While the writeback register is full, the load return's read stage holds
  the next load, and stores whose last write response has arrived wait
  behind it for their release and memory pass. Under precise mode a burst of
  loads that wait on the register file's write queues can therefore delay
  the pass of an unrelated store. This was found by reading the RTL and has
  not been measured.
* An uncorrectable lane in the return row of a split-check load drops only
  its own member's result, while for any other ganged load it drops the
  whole group's result. The CTA is killed in both cases, so only the
  registers of the killed CTA differ.
* A killed CTA's misses that already hold an MSHR still send their reads when
  older writes of the line have completed, possibly after the kill.
* With precise mode off, an AXI error on a load that is not the warp's last
  memory instruction still leaves that load's pending bit in decode until
  the CTA is freed. Decode leaves a halted warp's scoreboard out of the idle
  bit, so the idle bit then relies on the busy outputs of the collectors,
  pipes, write queues and LSU, sampled in two consecutive cycles. A hand-off
  that none of them shows for two cycles would let STATUS.quiesced rise
  early. No such hand-off is known, and none has been searched for beyond
  the system tests of quiesce and local reset.
* RAS now takes 26 record sources in one cycle (it took 15), with its rank
  counts rewritten as parallel counts. make synth-unit UNIT=gsc_ras gives
  -84 ps on the path report and +5 ps on the layout estimate, against -90 ps
  and +12 ps with 15 sources, and 5,717 um2 against 3,878 um2. The worst path
  in both runs is the error counters' add of the registered events, which
  make synth times at -215 ps in the core.
* The warp watchdog keeps counting while quiesce holds issue, so a quiesce
  that lasts past the limit logs WATCHDOG records for warps that are only
  held by the quiesce. The interface does not say whether quiesced cycles
  count.
* If the lowest waiting warp of a CTA halts while it waits at the barrier,
  the BARRIER record names the next warp that arrives after the halt. When
  none arrives before the barrier is found stuck, the record's warp, lane and
  pc are zero.
* The record checks take a data bit's SECDED column from the design's own
  code table (``DataColumn`` of ``gsc_secded_pkg``), as the collector and LSU
  testbenches do, so a wrong column in that table goes unnoticed by them.
* For a record raised by a random flip, the tests check every field that the
  flip fixes, but the PC only as an instruction that names the register (or
  a shared or global load). ICACHE_PARITY and L1_PARITY records are checked
  for class, line alignment and syndrome range only, because the layout of
  those RAMs is not specified. No test plants an I-cache or L1 parity error
  at the top level. AXI_STALL records of the AR and AW channels are checked
  field by field (axi_stall_ar, axi_stall_aw, axi_stall_load), those of the
  R and B channels only for their channel (watchdog_fires), and no top-level
  test raises one on the W channel.
* Three L1 RAMs have widths with no room for check or parity bits: the line
  buffers (64 x 256), the fill targets (256 x 197) and the write data
  (64 x 1152, 128 bytes and their strobes), as ``gsc_sim --rams`` lists them.
  A flip there would reach an installed line or a store unnoticed, unless
  they are protected in a way the widths do not show. The ``sbe`` runs flip
  bits in them in proportion to their size. This was found from the widths
  only, and the RTL was not read.
* A CTA whose warps do not fill its last gang forms smaller gangs for the
  rest (three warps in gangs of four give a gang of two and a lone warp), so
  those threads shuffle within 16 or 8 lanes, not 32.
* A case run from a random start (the rand variant) fails on the two-slice
  build for some seeds (case:sys_mixed@rand with seed 5, and
  case:sys_all_units@rand with seeds 5, 8 and 11), because concurrent
  assertions of the collector, placement, decode and exec fire at time 0,
  the first clock edge. The harness lowers rst_ni and gives that edge in the same time step,
  which is the likely cause, but this was not changed or proved. CI runs
  the rand variant with seed 1 only, which passes, and the full build was
  not tried with other seeds. The netlist has no assertions, so make gls is
  not affected.
* Lone warps' stores can wait past the watchdog limit behind a stream of
  scattered gang stores. Twelve gangs of four that store eight words per
  lane, each lane to a line of its own, beside 64 lone warps that store after
  60 ALU instructions, raise WATCHDOG records at the lone warps' first store
  (seed 1), because the gang stores keep the ordered path busy for the
  whole stream. store_stream_gang4 runs 16 gangs that store twice, and its
  lone warps reach their stores as the stream ends.
* A queued scrub has a proved bound only while the bank's write queue is at
  most half full. Above that, urgent writes go ahead of an aged scrub, and a
  stream of partial writes can take every cycle that starved reads leave, so
  the scrub waits for as long as the queue stays over half full. The
  collector testbench keeps a queue that full in its fill phase.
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
