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
* Corrected-error scrubbing of the I-cache and L1 recovers by invalidating
  the line; an I-cache tag error and data error in the same cycle produce one
  record only.

Design weaknesses
-----------------

* The full build misses 400 MHz in synthesis (make synth): the worst setup
  slack at the slow corner is -777 ps on the path report (-234 ps on the
  tool's layout estimate). The worst paths are the LSU write tracker, which
  scans 48 entries in one cycle, the operand latch into the first INT stage,
  and the divergence unit's resolution into the stop PC.
* The divergence unit keeps every split and merge table in flops, about
  119,000 flops and a third of the core's cells (make synth).
* The LSU input buffer (four ordered groups, about 10,000 bits) and the load
  return buffers (36,864 bits) are flops, above the 4,096-bit limit for flop
  arrays, so make synth refuses the design unless SYNTH_MEMORY_BITS is raised.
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
