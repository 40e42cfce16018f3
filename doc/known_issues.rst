Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in CI and is
reported, but does not fail the run (dv/known_failing.txt for unit tests,
dv/tests/known_failing.txt for top-level tests).

Failing tests
-------------

* case:sys_divergence@gang=2: the divergence kernel in gangs of two gives
  wrong r5 values for threads of split gangs with merge on (thread 10 of CTA
  0, seed 1, expects 0x1c226b36 and ends with 0x8bf6e763). It fails the same
  way in gangs of four.
* case:barrier_exit@gang=2: the barrier-with-exits kernel in gangs of two
  fires the gsc_diverge assertion on a ganged branch of a warp outside a gang
  (cycle 736 of seed 1). It fails the same way in gangs of four.
* case:barrier_deadlock: the BARRIER record of a barrier that cannot complete
  names no PC and no waiting thread, because a barrier arrival carries no PC
  to gsc_cta. The CTA is killed and reported correctly.
* reset_mid: the test expects the first APB access after rst_ni to complete
  within 3 cycles of the release. RAS now leaves reset through its own
  synchronizer, so the access completes in the fourth cycle, as the interface
  specification (Clock and reset) gives it. The test's bound predates that.
* case:sys_exit_reuse: warps placed into slots freed by exited CTAs wait more
  than 4,096 cycles for their first issue behind memory-bound warps, so the
  watchdog reports them in a fault-free run. The starvation claim of the slice
  scheduler does not get them in.
* double_bit: the CTA is killed and reported 19 cycles after the read, but
  register writebacks already in the pipes land in its slots after they were
  freed, because gsc_exec has no kill input and gsc_cta does not wait for
  them.
* case:sys_collector and case:sys_collector@sbe: the three-source FMA kernel
  gives collector stalls in 29.2% of issue cycles against the 5% target, and
  a watchdog record.

* kill_drain, poison_fadd, poison_fadd_gang4, poison_exit, kill_held_store,
  kill_store_error, kill_fill and the other kill tests: register writebacks carry CTA slot 0 instead of the slot of
  the warp whose row they write, so the register file cannot drop the writes
  of a dead CTA by its slot.
* kill_drain: nine cycles after the kill, another warp of the killed CTA
  issues the FFMA after an RCP that never issues, so the kill drops one
  instruction buffer entry and lets the next one go.
* kill_fill: eight cycles after the kill, the collector assertion that a
  granted slot holds an ordered instruction fires in slice 3, because the
  ordered path still grants a warp of the killed CTA.
* gang_member_dbe_2, gang_member_dbe_4, gang_dbe_store, gang_dbe_branch and
  gang_dbe_shfl: the RF_UNCORRECTED record of a ganged member names the
  member's own narrow warp together with the lane in the group (8m + l), so it
  points at the wrong thread.
* gang_dbe_branch: after a ganged branch with a double-bit error in one
  member kills its CTA, the next CTA placed on the same slots never
  completes.
* poison_lds and poison_lds_gang4: a double-bit error in a shared word read
  by a load is recorded with the interrupt, but the CTA is not killed, keeps
  issuing and is never reported.
* halt_quiesce: after an AXI error halts a warp, STATUS.quiesced never rises,
  so a local reset never gets past quiesce and the CTA gets no ABORTED report.
* poison_early: 20 cycles after a kill in gang 0 of a 1,024-thread CTA, the
  registers of warp slot 8 are written in every slice, although no warp was
  ever initialized in that slot.
* case:gang_partial: in a gang of four that has only three narrow warps (20
  threads), a shuffle after the gang re-joins returns the reader's own value
  for every source lane in the third warp, as if that warp were not part of
  the gang.
* table_dbe and table_sbe: the split and merge tables are still flops, so the
  fault injector has no table RAM to flip.
* gang_table_parity: the testbench force on the gang table entry is built
  only with GSC_GANG_TABLE_HOOK defined, which needs a gang manager with
  per-entry entry_q flops. This build has neither, so the test fails.
* case:table_flip@gang=4 (and case:table_flip@gang=2@l2=stall in the long
  list): in a branch-split gang, the odd lanes of one member issue the
  instruction after a MULLO ahead of the ADD that follows it. The same kernel
  in lone warps passes.

Missed targets
--------------

* 400 MHz at the slow corner: see the first design weakness below.

Mutant survivors
----------------

These rows of the mutant table are not killed by any test yet. make mutants
reports them but does not fail on them.

* Row 05 (the bank arbiter's busy output ignores a blocked bank) survives the
  collector testbench, which does not check the busy output.
* Rows 26 and 29 (a scrub write and a scoreboard clear stuck on in the
  register-file bank) survive the collector testbench and the reset,
  local-reset, random-state and single-bit system tests.
* Row 28 (a split gang parks at its current PC instead of the reconvergence
  PC) survives the divergence testbench and the gang system tests
  (case:sys_gang_split, case:shfl_gang4, case:nested_divergence).
* The LSU testbench has no cycle watchdog, so a write that never completes
  hangs it until the wall-clock limit. Rows 01 and 06 are therefore run
  against case:mem_global@l2=wbp instead.

Features not built
------------------

* The load split of joined gangs is not built. A ganged load that hits for
  some members and misses for others keeps the gang joined, which is correct
  but slower.
* Formal proofs and line and branch coverage are not set up yet. CI runs
  lint, elab, test and the mutants.
* Place and route and the equivalence check of the routed netlist have not
  been run.
* The pipes report which warp slots have work in flight (busy_slots_o of
  gsc_exec), but gsc_cta does not wait for it before freeing a CTA yet.
* Corrected-error scrubbing of the I-cache and L1 recovers by invalidating
  the line; an I-cache tag error and data error in the same cycle produce one
  record only.

Design weaknesses
-----------------

* The full build misses 400 MHz in synthesis (make synth, run with the
  memory limit raised until the tables and buffers move into RAM). The worst
  setup slack at the slow corner is -680 ps on the path report and -407 ps on
  the layout estimate. The worst paths are the divergence unit's resolution
  into the stop PC and its error output, the decode busy vector fed from the
  schedulers' wait state, and the LSU write tracker, which scans 48 entries
  in one cycle. The reduced build (make synth-reduced) shows -591 ps and
  -213 ps. The operand path into the first INT stage no longer fails,
  because that stage is now an operand latch.
* The exec's FMA stage 1 and INT stage 2 stay negative on the path report of
  make synth (-374 ps and -161 ps), which times the operand flops' fan-out
  without buffers. The layout estimate meets every register path of the exec
  by at least 102 ps. Place and route has not been run to tell which figure
  holds.
* The divergence unit keeps every split and merge table in flops, about
  119,000 flops and a third of the core's cells (make synth).
* The full build misses 400 MHz in synthesis (make synth): the worst setup
  slack at the slow corner is -777 ps on the path report (-234 ps on the
  tool's layout estimate). The worst paths are the LSU write tracker, which
  scans 48 entries in one cycle, the operand latch into the first INT stage,
  and the divergence unit's resolution into the stop PC. The divergence unit
  now takes the stop PC in a stage of its own. Synthesized alone (make
  synth-unit UNIT=gsc_diverge) it shows -638 ps on the path report, on the
  request pick into the select stage and the write stage into the context
  PCs, both nets of 30 or more loads before any buffering, and positive slack
  on the layout estimate. The whole core was not synthesized again.
* A table event of the divergence unit takes four cycles before fetch can use
  the warp again, three more than the flop tables took, and a warp no longer
  fetches another split while its branch resolves.
* Under a resolution in every cycle of one slice, parks, initializations and
  re-joins of that slice get through only once per burst (one skid entry).
  The ordered path carries one group per cycle for the whole core, so such a
  burst ends when any other slice or a memory instruction takes a cycle.
* When two slices find a table ECC error in one cycle, only one record is
  written (an uncorrectable one first). Every uncorrectable error still kills
  its CTA.
* gsc_cta does not read event_busy_o yet, so a killed CTA is freed after its
  fixed settle time and not when its table events have drained. The dropped
  events write nothing, so this is safe today.
* The top-level harness does not list TABLE_CORRECTED among the corrected
  classes, so a single-bit flip that lands in a live table row fails an sbe
  run with an unexpected record.
* The LSU input buffer (four ordered groups, about 10,000 bits) and the load
  return buffers (36,864 bits) are flops, above the 4,096-bit limit for flop
  arrays, so make synth and make synth-reduced stop at the memory limit.
  tool's layout estimate). The worst paths are the operand latch into the
  first INT stage and the divergence unit's resolution into the stop PC.
* The divergence unit keeps every split and merge table in flops, about
  119,000 flops and a third of the core's cells (make synth).
* The LSU input takes at most two groups in three cycles, because its buffer
  has two entries and a granted group arrives up to two cycles after ready_o.
  A stream of shuffles reaches 0.664 groups per cycle, against 0.995 with the
  former four entries.
* The load return completes one instruction per two cycles (read the lane
  RAMs, then write back), so a stream of L1-hit loads reaches about 0.53
  groups per cycle.
* The LSU synthesized alone (make synth-unit UNIT=gsc_lsu) meets 400 MHz on
  the tool's layout estimate with 77 ps to spare, but its path report shows
  -915 ps before repair. The worst paths are in the load return: the lane RAM
  read, SECDED decode and first failing lane into the error record, and the
  first lane of a failed piece into its fault address.
* The load return buffers report their SECDED errors with the shared-memory
  classes (SMEM_CORRECTED, SMEM_UNCORRECTED), because there is no class of
  their own, and a CTA killed on an LSU request gets no first error in its
  completion report, because gsc_cta takes the kill records of the
  collectors, the gang manager and the divergence unit only. The record
  itself reaches the FIFO and the interrupt.
* A killed CTA's fills that are already in MSHRs still send their reads when
  older writes of the line have completed, possibly after the kill.
* gsc_gang closes a forming gang on the first cycle without a new member,
  because warp_init_t carries no member count. This relies on gsc_cta placing
  the members of a gang in consecutive cycles, which it does.
* The collector-stall figure of the three-source FMA kernel
  (case:sys_collector, seed 1) is 41 stalls in 72,096 slice issues (0.06%),
  but only because the ordered-path limit turns those cycles into
  ordered-path holds (23,209, counted from the schedulers' hold event, which
  no RAS counter reads yet). Counted together, as stalls were counted before
  the limit, the figure would be 32.2%. The run takes 42,351 cycles
  against 42,309 without the limit. Its last 4,800 cycles or so are bound by
  the kernel's 768 final global stores, which precise mode drains at the AXI
  write rate (32 writes outstanding against a 200-cycle L2, 0.16 stores per
  cycle). The banks are not the bottleneck (39% busy, no cycle in which a bank
  idled while a collector waited on it).
* No top-level test yet runs a ganged store stream beside lone ALU warps, so
  the ordered-path limit for gangs and their claim on the member slices are
  exercised only by the ordinary gang kernels.
* While four collectors of a slice hold ordered instructions, the other four
  cannot keep up with one three-source FMA per cycle. In the collector
  testbench's spread-register stream with four stores held in collectors,
  stalls rise from 4.4% to 20% of cycles (4,798 FMAs in 6,000 cycles). This
  was measured once by hand and is not part of make unit-collector.
* Branches need the LSU input to be ready on the ordered path, like memory
  instructions, so a warp looping over ALU work waits for a slot behind
  stores during a store burst. The limit only frees collectors for straight
  ALU code.
* A collector of a dead CTA is freed once its reads in flight have returned,
  up to six cycles after the dead bit rises, not in the same cycle.
* In gsc_core the dead CTA vector is built from the kill pulses and cleared by
  warp initialization, until gsc_cta drives its own. The slot presence of the
  collectors and register files (busy_slots_o) is wired but not yet read by
  gsc_cta.
* The RAS block takes rst_ni without a synchronizer of its own.
* After an LSU fault, gsc_decode keeps the halted warp's memory wait and
  pending writes until its slot is placed again, so STATUS.quiesced and the
  core idle bit stay low until then. gsc_cta ignores the busy bit of halted
  warps, so completion is not affected.
* Register writebacks of a killed CTA still in the pipes land in rows the CTA
  owns until it drains; they are harmless but not dropped.
* With precise mode off, an AXI error on a load that is not the warp's last
  memory instruction leaves that load's pending bit in decode until the CTA
  is freed, so STATUS.quiesced and the core idle bit stay low until then.
* If the lowest waiting warp of a CTA halts while it waits at the barrier,
  the BARRIER record names the next warp that arrives after the halt. When
  none arrives before the barrier is found stuck, the record's warp, lane and
  pc are zero.
* A gang instruction held in the issue stages of its member slices waits
  there until every member slice has a free collector, and the other member
  slices issue nothing meanwhile. A slice without a free collector for a
  long time therefore stalls its partner slices too (seen in the issue
  testbench when one slice is starved of collectors for 400 cycles).
* The interface gives the address of a register-file error record as the
  RAM row, but not how the bank is numbered above it. The design reports
  {bank, row} (0x101 for row 1 of bank 1), and the tests check the low eight
  bits only. The address of a SMEM_UNCORRECTED record is not specified at
  all, so the tests do not check it.
* case:store_scatter@ctas=16: scattered single-word stores from 128 warps
  raise WATCHDOG records in a fault-free run. Warps whose next ALU
  instruction is ready (the ADD at the top of the loop, after their store has
  completed) go unissued for more than 4,096 cycles, perhaps because the
  slice's collectors are all held by stores waiting behind the 32
  outstanding writes. The store_scatter figure is measured with 32 warps,
  which stay under the limit.
* The reduced build is linted and elaborated, but its top-level tests run
  only in make test-top-long, which was not run.
