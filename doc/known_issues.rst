Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in CI and is
reported, but does not fail the run (dv/known_failing.txt for unit tests and
single cases of a unit testbench, dv/tests/known_failing.txt for top-level
tests).

The block is not released. A release needs every unit laid out clean on its
final RTL at both corners with its routed netlist proved equal, and this list
free of missing features, data corruption and hangs. No data corruption or
hang is known. Every unit of the two-slice build, slice 1 included, lays out
clean and equal on this revision with the ports of each corner timed against
that corner's clock tree, and the two-slice build assembled from the unit
layouts meets 400 MHz at both corners, but the full build misses 400 MHz on
the layout estimate, and CI misses its time targets.

Failing tests
-------------

No test is known to fail.

Missed targets
--------------

* 400 MHz at the slow corner is missed by the full build on the layout
  estimate. make synth gives a worst setup slack of -371 ps on the path
  report and -35 ps on the tool's layout estimate (2,271,854 cells), with
  the latest path of the estimate from a slice scheduler's share gate
  (gate_q) through its lone pick and the next share count into decode's
  hold flop of gangs of four (u_issue.four_full_q). The worst group of the
  path report runs from the gang manager's table entries into the fetch
  select's round-robin pointers (-371 ps, 251 endpoints) and the fetch
  in-flight flags (-329 ps). make synth-reduced meets the clock on the
  estimate (+103 ps, path report -356 ps). One round of three attempts
  registered the kill match, the collectors' dispatch, the per-warp issue
  updates of decode, the starvation terms and turns of gangs and the
  I-cache tag write, and moved both core builds to the higher synthesis
  effort (-1,099 ps and -276 ps before it, -509 ps and -87 ps after it).
  The two later rounds that cut the chains between decode and the
  schedulers for the assembled timing gave the figures above. Synthesis moves an
  unchanged path by about 80 ps between runs of a changed text, so the
  last steps of the estimate cannot be told from that spread.
* CI misses its time targets. The last run of .ci/run from a clean clone
  with an empty HOME, on eight cores with a gate-level run beside it for
  its first ten minutes, passed in 50 min 19 s of wall time and 196 minutes
  of processor time (user and system), against a target of 30 minutes. The
  run before it, on the previous revision, took 35 min 22 s and 132
  minutes. Of the runs that changed between the two, the LSU testbench
  took 38 s in both and the issue testbench 29 s and 32 s (one run each,
  by hand), so most of the difference has not been traced, and both runs
  shared the machine with other jobs. At 196 minutes of processor time two cores need at least 98
  minutes even if both stay busy throughout, and an earlier run held to two cores by processor affinity
  took 119 minutes before builds were shared (make test now runs the CI
  list and the unit testbenches of the coverage report on their coverage
  builds, and make coverage takes their counts). The two-core run was not
  repeated. Nothing was cut to fit the targets.

  The table below gives the processor time (user and system) of each step
  before and after the sharing, measured on the shared machine with at most
  three jobs and an empty compiler cache at the start. A step that these
  changes leave alone was measured once. The after column passes
  UNIT_TEST_COVERAGE=1 to make test-unit and make coverage, as CI does. make
  test-top ran 21 of the 193 runs of its two lists, and make mutants ran
  rows 01, 02, 04, 17, 21 and 31 (the tests unit-lsu, unit-fe and
  unit-gang).

  ================================================ ========== ===========
  Step                                             Before     After
  ================================================ ========== ===========
  make lint                                        187 s      not changed
  make elab                                        9 s        not changed
  make coverage-build                              898 s      not changed
  make build-top-reduced                           327 s      not changed
  make test-unit                                   1,322 s    1,780 s
  make test-top TOP_TEST_COVERAGE=1, 21 runs       329 s      not changed
  make mutants, six rows                           1,062 s    1,346 s
  make formal                                      655 s      not changed
  make coverage TOP_TEST_COVERAGE=1                1,653 s    2 s
  ================================================ ========== ===========

  In proportion, the 193 runs of make test-top take about 3,000 s. The
  after column of make mutants includes the unmutated builds of its three
  tests, which make test used to leave. Made alone without the compiler
  cache they took 549 s, so the six mutants themselves took about 797 s
  against 1,062 s before. The coverage report of make coverage was the
  same in both columns, and in both it missed three cover points because
  its top-level counts came from the 21 runs. The steps that take the most
  processor time are the top-level lists and the mutant builds.
* Verilator counts no hit on an arm whose statement is a return, so make
  coverage leaves such arms out and cannot see a real miss among them.

Mutant survivors
----------------

Row 26 survives its test (make mutants) since the scrub rule changed. It
resets the bank's scrub-write flag to 1, and a scrub now writes its row only
while the row's valid bit is set, which no row is after reset, so we take
it to be equivalent. It has not been proved. Row 38 survives its test
(make mutants). It resets the register file's
row-clear register to 1, which sets a bit of the row count while valid stays
low, and the banks read the count only under valid, so we take it to be
equivalent. An equivalence run of the whole register file was stopped after
30 minutes without an answer, so it is not proved (see the RTL mutants
document under Results). Row 31 is waived, because its change cannot be seen
at the core's ports, and the same document gives the argument. Row 29 is
proved equivalent in every run of make mutants.

The unit tests that killed the earlier survivors reach their faults only in
directed cases, so the random traffic around them still leaves gaps:

* The issue testbench's random run leaves the slice schedulers' ordered
  counts at zero, so only its directed cases run with a full share. Those
  cases cover a gang's claim beside the lone heads of its member slices,
  the turns of lone warps, pairs and gangs of four, a stalled slice and a
  killed claimant, each with one fixed arrangement of warps.
* The collector's busy output feeds the core's idle bit, STATUS.quiesced
  and the local reset's wait for idle. The collector testbench checks it
  through the held and rewrite cycles of every scrub. quiesce_scrub_reset
  quiesces as soon as ERR_COUNT0 shows the first correction of its planted
  errors, and quiesce_idle_scrub in the cycle after a flipped register's
  read issues, but neither can see from the ports whether a scrub is still
  queued. quiesce_idle_scrub reads the idle bit with STATUS.quiesced at
  every poll of four quiesce rounds and holds both to what the harness sees
  outstanding (transactions open at the L2, CTAs whose threads have all
  exited without a report). Seeds 1 and 2 passed (make test-top runs seed
  1, seed 2 was run by hand with gsc_sim). With nothing open, quiesced rose
  18 to 27 cycles after the quiesce write, and with 32 writes held open at
  the L2 on purpose it rose 4,518 cycles (seed 1) and 4,449 cycles (seed 2)
  later, after their responses. No poll showed the idle bit while the
  harness saw anything open, and every correction was counted. The test
  keeps its flips to bank 0 of each slice.

Verification gaps
-----------------

* slot_reuse places a warp in the cycle in which decode grants the queued
  advance of the slot's previous warp on few seeds. Before decode dropped
  such an advance, two of seeds 1 to 20 on the full build (5 and 20)
  tripped on it, so make test-top runs seeds 1 and 5, and make
  test-top-long runs all 20.
* The gate-level runs (make gls) take the synthesized netlist of the
  two-slice build without timing, not a routed one. The netlist keeps no
  observation points, so the case test there compares status, records,
  irq_o, memory and PERF_LANES with the model, but not registers or retired
  counts per thread. Kernels with a performance figure and kernels that
  fault do not run on it, and sys_fma_simd does not fit the two-slice
  build. The four-state run from X launches one CTA of EXIT instructions and
  otherwise keeps the ports idle, so unknown values under heavier traffic
  are checked only in two states, from a random start.
* The port budgets of the unit layouts (make pnr) cover the paths inside
  each unit only. Core synthesis times the paths between units flat, with
  no port delays between them, and make pnr-assembly times them on the
  routed units, but with an ideal top-level tree that balances the units'
  trees, no parasitics on the top-level wires, and glue logic that is
  buffered on a placement of its own rather than laid out with the units
  (Synthesis setup, Timing between units). No layout of the whole
  two-slice build or of the full build has been run. A full make pnr
  leaves about 50 GB of flow folders unless their intermediate files are
  removed.
* The LSU testbench cannot see whether the coalescer counts its waiting
  instruction in its busy CTAs and its empty flag. The instruction's slot
  in the load return keeps its CTA busy and the LSU not idle from dispatch
  until its last piece has returned, which covers every cycle of the wait.
  The kill cases (coalesce_kill_waiting_load and
  coalesce_kill_waiting_store), which kill the CTA of a waiting load or
  store, would therefore pass with a coalescer that left the waiting entry
  out of its busy CTAs. The no-lane cases (coalesce_no_lane_load and
  coalesce_no_lane_store) send their instruction while the held one has
  pieces left, and no case sends one in the cycle of the last piece. The
  random traffic makes each lane active with a probability of 85%, so it
  practically never sends an instruction without a lane.
* The bound on a held collector's wait (484 cycles) is not proved. A proof
  by induction and one by PDR gave no answer after about 20 minutes each,
  so only the collectors' assertion checks it in simulation, where the
  random runs of the arbiter's properties held a scrub for at most 11
  cycles. The queued-scrub bound is proved with every request in one bank
  and an aging limit of 4 (make formal, coll_arb:scrub_bound).
* The LSU testbench drops the memory model's words of every warp of a
  killed CTA (forget_cta), including words that stores wrote to the L2
  model before the kill. A later load of such a word by a warp of that CTA
  expects the word's initial value, so the check holds only while no such
  load is written back. With a fill case placed ahead of the kill cases
  that follow the drain, two or three loads of CTA 2 at
  offset 2,560 of their warps' regions were written back before the kill
  and failed on each of seeds 1 to 3. On seed 1 each returned the value
  that the L2 model held, for which the memory model had no entry. The
  case runs last instead, and make unit-lsu passes. Which stores wrote
  those words was not traced.
* No front-end testbench runs the two-slice configuration, so none checks
  that decode's take of an absent slice reads 0. The two-slice runs of
  make test-top (the reduced list) pass, but no gang is ever placed on an
  absent slice, so a wrong take there could not show in them.
* No test kills a CTA while one of its collectors holds a scrub, and no
  unit test clears a register row in each cycle of a scrub's sequence. The
  register file's assertion and the system test scrub_clear check the
  clear rule.

Features not built
------------------

Every feature of the requirements is built.

Design weaknesses
-----------------

* A branch whose target is the next instruction still splits a joined gang
  when the gang's active lanes disagree on it, because the divergence unit
  judges a ganged branch by the lanes' outcomes and not by comparing target
  and fall-through. The members then run alone until the gang re-joins at
  the reconvergence PC, and with merging disabled it never re-joins. Results
  are not affected. This was found by reading gsc_diverge_resolve, and no
  test measures its cost.
* The I-cache and the L1 carry parity, not a correcting code, so an error
  there is recovered by invalidating the line and fetching it again, never
  by correcting it in place.
* While four collectors of a slice hold ordered instructions, the other four
  cannot keep up with one three-source FMA per cycle. In the collector
  testbench's spread-register stream with four stores held in collectors,
  stalls rise from 4.4% to 20% of cycles. This was measured once by hand and
  is not part of make unit-collector.
* Only ganged groups claim event credits. A lone branch, barrier or exit
  relies on the round robin, which serves it whenever its slice has a
  credit in the cycle of its turn. A lone warp whose event waits for a
  credit has issued it and fetches nothing until it resolves, so it is not
  ready and its watchdog count stands still. Starvation there would raise
  no WATCHDOG record and would show only as a CTA that never reports.
  lone_credits looks for it with two CTAs in gangs of four and one in pairs
  running divergent branches and a barrier in every round, beside 16 lone
  warps in the same loop and 16 that branch as often without the barrier.
  On seeds 1 and 2 every lone warp finished. The longest wait of a lone
  warp was 127 and 145 cycles from a branch to its next issue, 74 and 121
  cycles from its barrier's last arrival to its next issue, and 16 and 15
  cycles from its CTA's last exit to the report, against a WATCHDOG limit
  of 4,096 (a ganged warp waited up to 247 and 263 cycles after a branch).
  make test-top runs seed 1, and seed 2 was run by hand with gsc_sim. The
  waits include instruction fills and branch resolution, because the
  ports do not show credits, and one arrangement of warps was run, so this
  shows no starvation there but bounds none.
* The interface gives no bound on the time from CTRL.quiesce to
  STATUS.quiesced. The system tests allow 5,000 cycles from the quiesce
  write, and quiesce_idle_scrub 5,000 from the later of that write and the
  L2's last answer.
* A request that has waited its limit at a table's select stage does not go
  ahead of a queued resolution of its own slot, which keeps the events of a
  warp in order. A pick is then served within 12 cycles, not eight, so the
  bound for 32 pending slots is 384 cycles. The event-input case of the
  divergence testbench saw at most 7 cycles per pick and 113 cycles per
  initialization (make unit-diverge).
* A credit claim ends only when its group is granted or its CTA dies. A
  claimant that stopped requesting for another reason would keep one
  credit reserved in each claimed slice. No such case is known.
* A collector of a dead CTA is freed once its reads in flight have returned
  and it holds no scrub, up to six cycles after the dead bit rises when it
  holds none, not in the same cycle.
* The LSU input's shared-memory range test is formed from the operands
  (one three-input sum of the low 17 bits and a carry-free zero test of the
  upper 15 bits), not from the address sum. The LSU testbench (make
  unit-lsu) runs it on loads and stores with upper operand bits set, with
  sums that wrap past 2^32 inside and outside the allocation, and at the
  allocation's end, for allocations of 0, 5 KB, 8 KB and 64 KB, against its
  own add-and-compare, and every case passes. The function was also
  compared with the add-and-compare by a SAT proof of a miter, which is not
  part of make formal.
* The collectors' and decode's registered dead bits rely on gsc_cta raising
  a dead bit in the cycle of its kill, and a CTA slot being placed again only
  once nothing of it is left in the slice. Assertions in both units check
  this in every simulation. The collector testbench modelled the dead bit a
  cycle after the kill and now raises it with the kill, as gsc_cta does.
* The initialization event takes a new warp's first PC from its running
  context at the select stage, not from the initialization, so anything that
  moved the context before that stage would start the warp at another PC.
  Decode drops a placed warp's queued advance for this reason (see Table
  storage in the Microarchitecture document), and no other path that moves
  a context before its first load is known. gsc_diverge_warp asserts that
  an advance reaching a running context is either one that the context
  owes, which it ignores, or finds the context ready and waiting for it. A
  context whose threads have all ended, halted or been killed ignores
  advances without a check. gsc_diverge_warp also asserts that no advance
  other than an owed one reaches a context between its initialization and
  the load of its initialization event. The decode testbench (make unit-fe) places a
  slot again in each of the eight cycles after its previous warp's last
  pair, with and without other advances queued. The slot reuse testbench of
  make unit-diverge places gangs of two and four, leader first and leader
  last with 0 to 8 idle cycles between members, and lone warps in an old
  member slice while the old leader's advance waits in decode. No advance
  reached a new warp there.
* A killed warp's fetch that is still on its way to decode (the few cycles
  from fetch's select through the tag and data stages) is kept from
  reaching a new warp of the slot only because a kill takes longer than
  that to drain and place the slot again. Fetched pairs carry no CTA, so
  decode could not tell such a pair from one of the new warp. This was
  found by reading gsc_ifetch and gsc_decode and has not been tested.
* A gang instruction held in the issue stages of its member slices waits
  there until every member slice has a free collector, and the other member
  slices issue nothing meanwhile (seen in the issue testbench when one slice
  is starved of collectors for 400 cycles).
* The LSU synthesized alone (make synth-unit UNIT=gsc_lsu) met 400 MHz on
  the layout estimate with 36 ps to spare, but its path report showed
  -477 ps, from the ordered-path port into the LSU input's fault lanes, and
  272 failing L1 endpoints down to -118 ps, from the drain's line into the
  target-row flops. That run came before the LSU input and L1 changes that
  followed it, and it has not been repeated.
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
* If the lowest waiting warp of a CTA halts while it waits at the barrier,
  the BARRIER record names the next warp that arrives after the halt. When
  none arrives before the barrier is found stuck, the record's warp, lane and
  pc are zero.
* For a record raised by a random flip, the tests check every field that the
  flip fixes, but the PC only as an instruction that names the register (or
  a shared or global load). A random flip's ICACHE_PARITY and L1_PARITY
  records are checked for class, line alignment and syndrome range only,
  because the layout of those RAMs is not specified. The whole record is
  compared only where a test plants the error (icache_data_parity,
  icache_tag_parity, l1_data_parity, l1_tag_parity). Those tests place their
  flips by the RTL's row layout (an L1 data row holds one beat with word w in
  bits 32w to 32w + 31, and the L1 tag row a 20-bit field per way with its
  parity bit on top), so a new layout needs new bit positions in them.
  AXI_STALL records of the AR, AW, W and B channels are checked field by
  field (axi_stall_ar, axi_stall_aw, axi_stall_w, axi_stall_load), those of
  the R channel only for their channel (watchdog_fires).
* The ``sbe`` runs flip RAM bits only. The I-cache tags and the gang table
  are flops with parity, and only tests that plant an error there reach them.
* A CTA whose warps do not fill its last gang forms smaller gangs for the
  rest (three warps in gangs of four give a gang of two and a lone warp), so
  those threads shuffle within 16 or 8 lanes, not 32.
* A slice counts as stalled only after its issue stage has waited 64
  cycles for a collector. Until then a starved gang held by the slice's
  limit still claims its other member slices, and a starved gang of four
  still holds the pairs, so the lone warps and pairs there can lose up to
  about 66 cycles at the start of a long collector stall. stalled_slice of
  the issue testbench (make unit-fe) has such a start and passes.
* The turns of gangs of four and pairs see a gang as starved one cycle
  after its scheduler's flag rises, which lets one more pair or gang of four
  instruction go ahead of a starved gang (the microarchitecture's Pipeline
  section gives the counts). We accepted that to keep the buffer heads off
  decode's hold flops. The starvation ORs of the turns read a registered
  term of every gang, and the turns join the hold after its flops, because
  the paths through the OR and then through the arbiter's grant into those
  flops were in turn the latest of make synth's layout estimate (see the
  400 MHz entry). The grant still reaches the hold flops through the lone
  claim, which the share needs.
* The divergence unit's assertion that a ganged branch holds no lanes of a
  warp outside a gang leaves dead warps out, because a group presented in
  its CTA's kill cycle reaches the check after the kill has cleared the
  gang entry. It therefore cannot see a ganged branch of a dead CTA
  presented later than that, which rests on the gang arbiter never granting
  a dead CTA.
* A corrected register read whose bank's scrub queue is full holds its
  collector until the scrub is queued, up to 484 cycles by the interface's
  bound, and a shared load with corrected words writes back up to 64 cycles
  later. A burst of upsets therefore costs issue slots, which shows in the
  collector stalls. The bank burst of the collector testbench (make
  unit-collector) measures its corrected reads in several banks in rounds
  that start from drained scrub queues, because held collectors stall issue
  once the queues are full.
* The execution pipes share one leading-zero count, carry-select adder and
  carry-save array from rtl/common, but the carry-free negate of the SFU
  lane is still written out twice in that lane. The mutant draw takes no
  line from rtl/common, so no mutant row lies in the shared arithmetic,
  which the vectors of make unit-exec and the blocks' own assertions check.
* The interface does not say whether a lookup that drops an I-cache way
  for tag parity also reports that way's instruction parity error, or in
  which order two ICACHE_PARITY records of one cycle are kept.
  icache_parity_pair accepts either and saw only the tag record.
* scrub_clear cannot see from the ports whether a queued register scrub met
  the next CTA's row clear. Its placements came 12 to 13 cycles after the
  previous report, so the race was most likely not reached, and only the
  register file's assertion stands for the rule.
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
* An instruction fill answered with SLVERR or DECERR gives its AXI_FILL record
  only when a warp fetches the failed line, through decode's fault of the
  failed pair. Fetch selects no warp under quiesce, so a fill started before
  quiesce and answered with an error under it leaves only a failed line in the
  I-cache. A local reset before resume invalidates that line, and the L2's
  error answer then leaves no record, no count in the AXI counter and no
  interrupt. quiesce_fill_error runs both cases in make test-top and passes.
* The idle bit leaves out the CTA unit's staging register and placement
  engine, so STATUS.quiesced can rise while an accepted CTA is still being
  placed (CTRL.quiesce written a few cycles after the acceptance). STATUS then
  shows no resident CTA, and the CTA becomes resident under quiesce and runs
  once quiesce is cleared. A local reset in that window still gives the CTA
  its ABORTED report, because the abort reports a staged descriptor, moves a
  CTA that is being placed to its report, and is done only once both are
  reported. The CTA testbench (make unit-cta) aborts a CTA at every third
  cycle from its acceptance until it runs, and local_reset_sweep writes
  CTRL.local_reset at every offset from 0 to 40 cycles after the last
  acceptance (make test-top). Both pass.
