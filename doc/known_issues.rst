Known issues
============

Each line names a failing test, a missed target, a weakness or a feature not
yet built, with its reason. A test listed here still runs in CI and is
reported, but does not fail the run (dv/known_failing.txt for unit tests,
dv/tests/known_failing.txt for top-level tests).

Failing tests
-------------

* case:store_scatter@ctas=16: scattered single-word stores from 128 warps
  raise WATCHDOG records in a fault-free run. Warps whose next ALU
  instruction is ready (the ADD at the top of the loop, after their store has
  completed) go unissued for more than 4,096 cycles. The store_scatter figure
  is measured with 32 warps, which stay under the limit.

Missed targets
--------------

* 400 MHz at the slow corner. make synth gives a worst setup slack of
  -984 ps on the path report and -505 ps on the tool's layout estimate. The
  worst path runs from the divergence unit's table write stage into the
  running contexts' PCs, a net that fans out to every warp of the slice.
  make synth-reduced gives the figures in the README. Place and route has
  not been run.

* Cover points of the verification plan: make coverage hits 39 of 42 and
  fails. No test fills a register-file write queue (rf_write_queue_full),
  brings a collector's three same-bank operands and a queued scrub of that
  bank into one cycle (same_bank_sources_scrub), or has all 16 barriers
  holding arrivals at once (barriers_16_in_use). Lines (99.7%) and branches
  (99.0%) of rtl/ are above the 90% limit.
* Verilator counts no hit on an arm whose statement is a return, so make
  coverage leaves such arms out and cannot see a real miss among them.

Mutant survivors
----------------

These rows of the mutant table are not killed by any test yet. make mutants
reports them but does not fail on them.

* Row 05 (the bank arbiter's busy output ignores a blocked bank) survives the
  collector testbench. Its busy check after a scrub command never finds the
  collector otherwise idle, because no test scrubs a row while the collector
  is empty.
* Row 33 (a gang-of-four ordered instruction not held at the ordered-path
  limit) survives, because no test runs a ganged store stream beside lone
  warps.
* Rows 29 and 31 are waived with the reasons given in dv/mutants/mutants.rst.

Features not built
------------------

* The load split of joined gangs is not built. A ganged load that hits for
  some members and misses for others keeps the gang joined, which is correct
  but slower.
* Formal proofs are not set up yet. CI runs lint, elab, test and the mutants,
  but not make coverage.
* Place and route and the equivalence check of the routed netlist have not
  been run.
* The ordered-path holds are counted only by the testbench's scheduler probe
  (+coll_probe). RAS has no register for them yet.
* The Murphi message model does not yet contain the drop of a killed CTA's
  held store, which retires it from the write table as if answered.
* Corrected-error scrubbing of the I-cache and L1 recovers by invalidating
  the line. An I-cache tag error and data error in the same cycle produce one
  record only.

Design weaknesses
-----------------

* The collector-stall figure of the three-source FMA kernel
  (case:sys_collector, seed 1) is 125 stalls in 72,096 slice issues (0.17%)
  only because the ordered-path limit keeps four collectors of a slice free.
  In 25,849 slice cycles every eligible head was an ordered instruction held
  by the limit, and counting those cycles as stalls the figure would be
  36.0%, against 29.2% before the limit. The run takes 42,429 cycles against
  43,406 before. Its tail is bound by the kernel's 768 final global stores,
  which precise mode drains at the AXI write rate (32 writes outstanding
  against a 200-cycle L2, 0.16 stores per cycle). The banks are not the
  bottleneck (39% busy, no cycle in which a bank idled while a collector
  waited on it).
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
  the layout estimate with 77 ps to spare, but its path report shows -915 ps.
  The worst paths are in the load return: the lane RAM read, SECDED decode
  and first failing lane into the error record.
* A table event of the divergence unit takes four cycles before fetch can use
  the warp again, three more than the flop tables took, and a warp no longer
  fetches another split while its branch resolves.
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
  those threads shuffle within 16 or 8 lanes, not 32. The reference model's
  launch capacity check still counts such warps as one whole gang, which no
  test has compared against placement yet.
* The collectors' busy output drops in the cycle in which a bank commits a
  scrub rewrite, two cycles after the scrub command, so the core idle bit
  can rise one cycle before that write lands. Whether a local reset can cut
  such a write off has not been checked.
* A branch-split gang re-joins only once decode holds no instruction of any
  of its live members, so each re-join can wait for a long-latency result.
  The effect on performance has not been measured.
