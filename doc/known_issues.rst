Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in CI and is
reported, but does not fail the run (dv/known_failing.txt for unit tests,
dv/tests/known_failing.txt for top-level tests).

Failing tests
-------------

* case:barrier_deadlock: the BARRIER record of a barrier that cannot complete
  names no PC and no waiting thread, because a barrier arrival carries no PC
  to gsc_cta. The CTA is killed and reported correctly.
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

Missed targets
--------------

* Collector stalls of the three-source FMA kernel at the top level: 29.2%
  against at most 5% (make test-top, case:sys_collector). The collector
  testbench reaches 4.5% with its own stream (make unit-collector).
* 400 MHz at the slow corner: see the first design weakness below.

Features not built
------------------

* The load split of joined gangs is not built. A ganged load that hits for
  some members and misses for others keeps the gang joined, which is correct
  but slower.
* Formal proofs, line and branch coverage and the mutant runs are not set up
  yet, so CI runs lint, test and elab only.
* Place and route and the equivalence check of the routed netlist have not
  been run.
* Corrected-error scrubbing of the I-cache and L1 recovers by invalidating
  the line; an I-cache tag error and data error in the same cycle produce one
  record only.

Design weaknesses
-----------------

* The full build misses 400 MHz in synthesis (make synth): the worst setup
  slack at the slow corner is -777 ps on the path report (-234 ps on the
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
* Register writebacks of a killed CTA still in the pipes land in rows the CTA
  owns until it drains; they are harmless but not dropped.
* The RAS block takes rst_ni without a synchronizer of its own.
* After an LSU fault, gsc_decode keeps the halted warp's memory wait and
  pending writes until its slot is placed again, so STATUS.quiesced and the
  core idle bit stay low until then. gsc_cta ignores the busy bit of halted
  warps, so completion is not affected.
* The reduced build is linted and elaborated, but its top-level tests run
  only in make test-top-long, which was not run.
