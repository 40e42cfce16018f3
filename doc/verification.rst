Verification
============

We check Greta-SC at two levels. The system tests run the whole core in a C++
harness against an instruction-level reference model, and the unit
testbenches drive the hardest units alone against their own models. Every
expected value comes from a model or from host arithmetic, never from the
design. The RTL carries concurrent assertions on its handshakes, FIFOs and
invariants, and every simulation runs with them on.

Testbench
---------

The reference model (``dv/model``) executes a CTA thread by thread from the
instruction-set document, with FP32 from host IEEE arithmetic and
``std::fma``. It returns every thread's final registers, retired count and
halted flag, the completion status, the first error record and the final
memory. The assembler (``dv/asm``) encodes the hand-written kernels of
``dv/tests/cases``, and each kernel's header line sets up its launch.

The harness (``dv/harness``) wraps the Verilated core, ``dv/tb/gsc_tb_top.sv``.
It contains the AXI L2 model (random latency, reordering, interleaving,
backpressure and error responses), the work distributor, the APB driver and
the fault injector, which flips stored bits in the RAM models. The monitor
follows every issue and register write at the core's observation points, and
together with the L2 model it checks these rules as they happen:

* every thread issues each instruction of its path once and in order, starts
  at the entry PC and issues nothing after its exit,
* an issue mask stays inside the warp's live lanes,
* a gang group issues in all of its member slices in one cycle, for one CTA
  and one PC,
* register r of warp w is written in bank (r + w) mod 4,
* the L2 model refuses a burst of the wrong shape, a request changed or
  dropped before its ready, a read of a line while a write to it is
  outstanding, and RREADY or BREADY low while a response is offered.

At the end a ``case:`` test compares every CTA with the model: status, first
error, registers, retired counts, halted threads and memory. Every error
record, in a completion report or in the record FIFO, is compared in all its
fields except the cycle stamp. A record that an injected bit flip raised is
matched against the fault injector's log, which gives its RAM location, lane,
syndrome and owning warp. The other system
tests (``launch_error``, ``placement_R``, ``reset_mid``, ``double_bit``,
``local_reset``, ``random_errors``, ``mixed_ctas``) add their own checks,
which the System tests document lists.

Unit testbenches sit in ``dv/unit``, one folder per unit, each with its own
model:

============ ====================================================================
Testbench    What it drives and checks
============ ====================================================================
cta          placement, barriers, drain, kill and abort against a placement and
             barrier model, full and reduced builds
collector    collectors, bank arbiter and register file under random traffic with
             single-bit upsets, against a shadow register file and a scoreboard
diverge      random structured programs, eight splits, barriers, gang split and
             re-join, table parity, against a per-thread model, and the reuse
             of a slot by lone warps and gangs while the old leader's advance
             waits in decode's queue
exec         INT, FMA and SFU pipes against host arithmetic, with the SFU's ulp
             bounds
fe           instruction decoding, the I-cache with fills, parity and
             invalidate, issue with the scoreboard and gangs, the lane of
             fill-fault and invalid-op records and their absence in the kill
             cycle, and decode's advances when a warp slot is placed again
gang         ordered-path arbiter and gang formation
lsu          coalescing, shared memory, L1, MSHRs and the AXI master against an
             L2 model and a memory model
model        the reference model and the assembler against hand-computed cases
ram_map      the ASAP7 macro mapping of the RAM wrappers
ras          registers, records, counters, interrupt, quiesce and local reset
============ ====================================================================

Running
-------

=================== =============================================================
Target              What runs
=================== =============================================================
make lint           Verilator and slang on the full and reduced builds
make elab           synthesis reads both builds and refuses latches, loops and
                    undriven or multiply driven nets
make test           every unit testbench, the harness checks, the CI list on the
                    full build and the reduced list on the two-slice build
make test-top-long  the long list with six seeds, outside CI
make mutants        the 30 one-line RTL faults of ``dv/mutants``
make formal         the formal proofs of ``formal``, then their properties in a
                    random run in Verilator (make formal-sim) and in the
                    simulator (make formal-sim-team)
make coverage       coverage builds of the system simulator and the unit
                    testbenches, the CI list and the unit tests on them, and the
                    line, branch and cover-point report of ``rtl/``
make gls            the two-slice netlist in the simulator, a case test and a
                    reset from unknown state, outside CI
=================== =============================================================

CI runs lint, elab, test, mutants, formal and coverage in that order. It
first builds the coverage build of the full-size simulator beside the
two-slice simulator, because make test runs the CI list on the coverage build
and make coverage takes its counts (see Coverage), so CI runs the list once
and never builds the plain full-size simulator. Every Verilator build goes
through ccache, so the Verilator runtime and the objects that a build shares
with an earlier one are compiled once. CI sizes its jobs from ``nproc``: half
the cores, and at least two, for mutants, proofs and coverage units, and all
but two cores, and at least two, for the top-level tests.

Before formal and coverage joined it, one such run took 22 minutes on an
eight-core machine shared with other jobs, with two compiler jobs per build
and two mutants at a time:

========================== ==========
Step                       Wall time
========================== ==========
lint                       80 s
elab                       5 s
both simulator builds      261 s
test                       374 s
mutants                    602 s
========================== ==========

A test named in ``dv/known_failing.txt`` or ``dv/tests/known_failing.txt``
still runs and is reported, and the Known issues document gives its reason.
A line of ``dv/known_failing.txt`` can also name one case of a unit
testbench (target, testbench and case). The testbench then reports the
case's failed checks as known failures, and the target passes if nothing
else fails.
The same holds for a proof named in ``formal/known_failing.txt`` and a cover
point named in ``dv/coverage/known_missed.txt``. make formal and make
coverage take about 3 and 13 minutes (see below).

Features
--------

The status column says whether the named checks pass today. "Known failing"
means the test runs and is listed in the known-issues document.

.. list-table::
   :header-rows: 1
   :widths: 28 44 14 14

   * - Feature
     - Test or assertion
     - Make target
     - Status
   * - INT32 ALU operations
     - unit exec random and edge operands; case:int_alu lone and in gangs of
       two and four
     - unit-exec, test-top
     - passes
   * - Byte-SIMD SAD and rounding average
     - unit exec; case:sad_avg
     - unit-exec, test-top
     - passes
   * - FP32 FMA with round-to-nearest-even
     - unit exec against ``std::fma``; case:fp32_ops
     - unit-exec, test-top
     - passes
   * - FP16x2
     - unit exec; case:fp16x2
     - unit-exec, test-top
     - passes
   * - RCP, RSQ, EX2 and LG2 within their ulp bounds
     - unit exec (100,000 vectors in CI, four million SFU results in the long
       run). The kernel case:sfu is in no system list yet.
     - unit-exec, unit-exec-long
     - passes at unit level only
   * - Global and shared load and store
     - unit lsu directed and random traffic; case:mem_global, case:mem_shared
     - unit-lsu, test-top
     - passes
   * - Shuffle within a gang
     - case:shfl_lone, case:shfl_gang2, case:shfl_gang4
     - test-top
     - passes
   * - CTA barrier
     - unit cta barrier tests, also a late arrival of a halted warp; unit
       diverge barrier programs; case:barrier_exit, case:barrier_exit@gang=2,
       case:sys_prodcons
     - unit-cta, unit-diverge, test-top
     - passes
   * - Branches with their reconvergence PC
     - unit diverge random programs; case:branch_uniform, case:branch_divergent,
       case:nested_divergence, case:loops
     - unit-diverge, test-top
     - passes
   * - Occupancy from the register count
     - unit cta occupancy test; placement_33, placement_40, placement_64
     - unit-cta, test-top
     - passes
   * - I-cache, 4-way, 128-byte lines, parity
     - unit fe I-cache test with random fill latency, fill errors (two lines
       with two different errors), parity faults and invalidates, some aimed
       from the cycle before a last beat to two cycles after it
     - unit-fe
     - passes
   * - Instruction buffer of two entries and per-warp scoreboard
     - unit fe issue test against an issue model with hazard checks
     - unit-fe
     - passes
   * - Gang formation, split on divergence and re-join
     - unit gang formation; unit diverge gang phase and gang kill phase (a
       ganged branch presented in its CTA's kill cycle); unit diverge slot
       reuse (gangs placed while the old leader's advance waits in decode);
       case:sys_gang_split,
       case:gang_member_exit, case:sys_divergence@gang=2
     - unit-gang, unit-diverge, test-top
     - passes
   * - Load split of a gang
     - unit lsu split-check cases; unit diverge load-split phase; unit fe
       decode load-split testbench; case:lsplit_shfl, lsplit_branch,
       lsplit_barrier, lsplit_exit, lsplit_loop (gangs of four and two, policy
       set and clear), sys_lsplit_fault, sys_lsplit_fault_shfl,
       sys_lsplit_fault_bra, sys_lsplit_misaligned, sys_lsplit_store_err,
       sys_lsplit_invalid, sys_lsplit_fill, lsplit_kill_4, lsplit_kill_2,
       lsplit_kill_reuse, perf_fma
     - unit-lsu, unit-diverge, unit-fe, test-top
     - passes
   * - Gang and split table parity
     - unit diverge parity phase; table_sbe, table_dbe, table_pair (also on
       the two-slice build), gang_table_parity
     - unit-diverge, test-top
     - passes
   * - Slice schedulers, greedy-then-oldest, ganged issue only with all
       member slices free
     - unit fe issue test, with kill_in_stage (design review case 104, a
       staged pair killed while one member slice has no free collector) and
       kind_alternation (case 103, a gang of four and two pairs around a
       held slice); unit fe scheduler claim test (a staged instruction
       killed with go_i low and with go_i set); harness monitor (one group,
       one cycle); decode's check that every issue update meets a load of
       its slice's issue stage
     - unit-fe, test-top
     - passes
   * - Lone claim of a slice from the scheduler's flops, one cycle too many
       when a starving warp loses its readiness without issuing
     - unit fe scheduler claim test (a kill, a halt and a dropped head of a
       starving ready warp, and a starving store held by a full share);
       lone_at_leader of the issue test (a lone store at a leader slot
       starving behind a full share beside lone stores of the other slices,
       no claim); the scheduler's assertions on the claim
     - unit-fe
     - passes
   * - LSU-path share of four collectors per slice, for lone warps and
       gangs, and the turns they take at it
     - unit fe issue test, ordered-limit case (one slice held at the limit
       beside gangs of four and two and lone warps), quiesce_turns,
       lone_claimant_killed, four_beside_pairs, stalled_slice,
       turn_without_claim, turn_counts_as_claim, claim_counts,
       fours_and_pairs_turns and turns_after_the_flag (design review cases
       61, 63, 65 to 69 and 71 to 73); unit fe scheduler turns test
     - unit-fe
     - passes at unit level only
   * - Branches granted without the LSU, event credits and the credit claim
     - unit gang credit cases (a branch granted while the LSU is not ready,
       random kinds against the testbench's own credit count, a gang of four
       that claims against lone branches, a claim held by an exit pair with
       the LSU input closed); the arbiter's and the core's credit assertions;
       lone_credits (lone warps that branch and wait at barriers beside gangs
       of four and pairs doing the same, every lone warp finishing)
     - unit-gang, test-top
     - passes
   * - Event input of the divergence tables
     - unit diverge event-input case (a 32-slot table with a resolution or
       barrier event offered in every cycle within four credits, an
       initialization requested in every cycle, void entries and kills; no
       entry lost or served twice, every credit back, each pick served
       within 12 cycles); every presented event group returns its credits
       in the other unit diverge phases
     - unit-diverge
     - passes
   * - Issue performance events
     - unit fe performance case (a gang of four blocked by one slice, held
       stores with and without an LSU backlog, an ALU warp beside held
       stores); unit ras counter test with PERF_MEMSTALLS
     - unit-fe, unit-ras
     - passes
   * - Split table of eight entries and merge table, interleaved splits
     - unit diverge; case:eight_splits, case:eight_splits_exit
     - unit-diverge, test-top
     - passes
   * - Register file banks and SECDED per word
     - unit collector array checks; harness monitor (bank of every write)
     - unit-collector, test-top
     - passes
   * - Operand collectors and bank arbiter, correction and scrub on read
     - unit collector random traffic with upsets, directed races and a scrub
       with the collector otherwise empty (busy until the rewrite)
     - unit-collector
     - passes
   * - Fixed pipe latencies known to the scoreboard
     - unit fe issue test; unit exec writeback timing
     - unit-fe, unit-exec
     - passes
   * - Coalescing into 128-byte requests
     - unit lsu, whose monitor checks the coalescer's waiting entry in every
       cycle (ready high exactly while it is empty, the move-up with the
       held instruction's last piece, no wait for an instruction with no
       lane), with the cases coalesce_no_lane_load, coalesce_no_lane_store,
       coalesce_kill_waiting_load and coalesce_kill_waiting_store; the L2
       model's burst checks
     - unit-lsu, test-top
     - passes
   * - Shared memory, 32 SECDED banks with conflict replay
     - unit lsu bank-conflict and broadcast cases
     - unit-lsu
     - passes
   * - L1, write-through, 64 MSHRs
     - unit lsu (64 data reads in flight is checked)
     - unit-lsu
     - passes
   * - AXI master, 64 reads outstanding
     - unit lsu; the L2 model's protocol checks in every system test
     - unit-lsu, test-top
     - passes
   * - LSU input and load return at one group per cycle
     - unit lsu streams of shuffles (at least 0.95 groups per cycle), lone-warp
       L1-hit loads and split-check L1-hit loads of gangs of two (at least
       0.9 each)
     - unit-lsu
     - passes
   * - CTA dispatch, allocation, exit tracking and completion reports
     - unit cta; mixed_ctas; every case: test (one report per CTA)
     - unit-cta, test-top
     - passes
   * - Launch error for a descriptor that never fits
     - unit cta oversized test; launch_error
     - unit-cta, test-top
     - passes
   * - APB registers, records and interrupt
     - unit ras access, record, class and interrupt tests; record read-out in
       every system test
     - unit-ras, test-top
     - passes
   * - Performance counters
     - unit ras counter test; every system run compares PERF_ISSUES and
       PERF_LANES with the issues it saw
     - unit-ras, test-top
     - passes
   * - Every field of the error record, for every class the tests raise
     - the first error of every ``case:`` test and its FIFO record;
       launch_error; the poison, kill and table tests; the ``sbe`` variants
       and scrub_same_bank against the injector's log; table_sbe and
       table_dbe; the planted I-cache, L1 and LSU check-bit errors below;
       fault_lane, fault_lane_gang2 and fault_lane_gang4 (every AXI_FILL and
       INVALID_OP record of groups whose lowest lanes have exited or wait in
       another split, against the model's halting groups)
     - unit-model, test-top
     - passes
   * - Load return buffer errors with their own classes
     - ret_sbe, ret_dbe
     - test-top
     - passes
   * - SECDED on the L1 line buffers, MSHR target rows and write data
     - line_sbe, line_dbe, target_sbe, target_dbe, wdata_sbe, wdata_dbe,
       wdata_dbe_gang4, each with the whole record, the class counters and
       the model's results; all but the gang of four also on the two-slice
       build
     - test-top
     - passes
   * - Per-warp watchdog
     - unit fe issue test (watchdog window, and held stores whose count
       stands still under an LSU backlog and reaches the limit once it
       clears); case:store_scatter@ctas=16 with no record; watchdog_fires
       (WATCHDOG records on real warps at PCs of their path with a 40-cycle
       limit)
     - unit-fe, test-top
     - passes
   * - AXI port watchdog (AXI_STALL records)
     - unit lsu: AWREADY and ARREADY held low, a read answered after 300
       cycles and WREADY held low, at a limit of 64, one record per channel
       and episode; no record in the rest of the run at the reset limit;
       axi_stall_aw, axi_stall_ar, axi_stall_load
     - unit-lsu, test-top
     - passes
   * - Every error event of a cycle gets its record or moves the overflow
       count
     - unit ras, every source in one cycle against the log model, one
       stamp for the records of one cycle, and the four-free rule; unit
       collector bank burst (one upset in each of 192 rows read by
       three-source FMAs, 63 cycles with corrected reads in two banks or
       more, 32 of them in a row, with consumed double-bit reads of two
       CTAs in one cycle among them, every record and kill request checked
       against the planted rows); dbe_two_banks and dbe_two_slices_gang4
       (two consumed double-bit errors of one CTA in two banks or two slices,
       both records with one stamp and the first error of the lower bank or
       slice); unit diverge, a ganged branch with table errors in both
       member slices; unit fe, a tag and a data error of one lookup lane in
       one cycle and tag errors of both lanes; table_pair at the top level
       (table errors of two slices read in one cycle);
       case:sys_collector@sbe with seeds 1 to 3; record_staging (corrected
       errors in two register files beside a kill, every event counted)
     - unit-ras, unit-collector, unit-diverge, unit-fe, test-top
     - passes
   * - Branches that do not wait for the LSU
     - store_stall_loop (looping warps finish their loops while write
       responses are held); branch_barrier_scatter (branch-dense gangs beside
       barrier arrivals queued behind scattered stores); unit diverge event
       input with a resolution, a barrier arrival and an initialization
       offered every cycle; unit gang credit claim with the LSU input closed
     - test-top, unit-diverge, unit-gang
     - passes
   * - Quiesce and local reset
     - unit ras local reset, and local resets with CTRL.quiesce written 0 in
       each step of the sequence or left at 1; unit lsu drain with no new
       instructions, and fill_ar_free_and_held (fills offered with AR free and
       while a data read holds AR); unit cta abort at every third cycle from
       a CTA's acceptance until it runs; unit fe I-cache test, a miss met by
       quiesce from its select to five cycles later; unit fe decode busy
       bit of a warp halted with a stale pending load (precise mode off);
       local_reset; quiesce_scrub_reset (scrubs queued as quiesce starts);
       quiesce_idle_scrub (STATUS.quiesced and the idle bit polled while
       scrubs are queued and writes are open at the L2);
       imprecise_axi_quiesce (precise mode off, a failed load that is not the
       warp's last memory instruction); quiesce_sweep, quiesce_sweep_gang,
       quiesce_sweep_barrier and the three local_reset_sweep tests (CTRL
       written at every cycle of a window around a new CTA's first fills),
       and their full sweeps in the long run; quiesce_fill_error (a fill
       that fails under quiesce, then resume or local reset)
     - unit-ras, unit-lsu, unit-cta, unit-fe, test-top, test-top-long
     - passes
   * - Correctable errors fixed inline and scrubbed
     - unit collector upsets; unit lsu shared-memory upset;
       case:sys_prodcons@sbe; case:sys_collector@sbe; scrub_same_bank
     - unit-collector, unit-lsu, test-top
     - passes
   * - I-cache and L1 parity: invalidate, refetch, replay
     - unit fe parity faults; unit lsu L1 data and tag parity, with every
       field of their records; icache_data_parity, icache_tag_parity (the
       tag test also sees the line filled again), l1_data_parity,
       l1_tag_parity
     - unit-fe, unit-lsu, test-top
     - passes
   * - Uncorrectable error kills only its CTA
     - unit collector single and double in one row; unit cta fault and kill;
       double_bit
     - unit-collector, unit-cta, test-top
     - passes
   * - SLVERR and DECERR give a precise fault
     - case:fault_axi_read, case:fault_axi_write, case:sys_axi_piece,
       fault_fetch; fault_fetch_lane and fault_invalid_lane (lone and in
       gangs of two, the lower threads exited or waiting in another split);
       unit fe fault records (lowest active lane, lone, ganged and beside a
       halted member); random_errors in the long run
     - unit-fe, test-top, test-top-long
     - passes
   * - Stuck barrier reported
     - unit cta deadlock test; case:barrier_deadlock
     - unit-cta, test-top
     - passes
   * - The two-slice build
     - the tests of ``dv/tests/reduced_tests.txt``; unit cta reduced build
     - test-top, unit-cta
     - passes

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 40 30 14 16

   * - Figure
     - Test
     - Make target
     - Status
   * - 0.85 of peak lane issues, FMA and byte-SIMD, 96 narrow warps ganged
     - case:sys_fma_simd
     - test-top
     - passes
   * - Lane utilization with merge at least 1.3 times that without
     - case:sys_divergence
     - test-top
     - passes
   * - Collector stalls at most 5% of issue cycles
     - case:sys_collector; the collector testbench's own stream
     - test-top, unit-collector
     - passes
   * - Bit-exact with a single-bit error every 1,000 cycles
     - case:sys_prodcons@sbe, case:sys_collector@sbe (seeds 1, 2 and 3)
     - test-top
     - results exact in both; every seed passes
   * - A double-bit error killed and reported within 200 cycles, others exact
     - double_bit
     - test-top
     - passes

Invariants
----------

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Invariant
     - Checked by
     - Make target
   * - Every thread retires each instruction on its path once, in order
     - harness monitor (path, order, nothing after exit); model comparison of
       retired counts; unit diverge per-thread traces
     - test-top, unit-diverge
   * - A warp's split masks are disjoint and cover its live threads
     - unit diverge model comparison of every presented split; issue mask
       inside live lanes in the harness monitor
     - unit-diverge, test-top
   * - Gang members share one PC
     - harness monitor (one group, one PC, one cycle); unit gang; unit diverge
       gang phase
     - test-top, unit-gang, unit-diverge
   * - No operand is read before its producer writes back
     - unit fe issue hazard checks; unit collector scoreboard model; register
       comparison with the model
     - unit-fe, unit-collector, test-top
   * - Every AXI request is answered once
     - unit lsu end-of-run count of requests against answers; L2 model
       (ready held, no request dropped); local_reset (nothing outstanding
       after it)
     - test-top, unit-lsu

Formal proofs
~~~~~~~~~~~~~

SymbiYosys proves the bank arbiter, the gang manager and the split and merge
tables at small sizes, and decode's gang arbiter against a reference. Each harness in ``formal`` instantiates its unit and
drives it from a small model of the neighbouring units, which turns free
input bits into legal stimulus, so the solver sees only what the interface
allows. Every property is written twice in the harness: once as a clocked
assertion of one expression, which the proof reads, and once as a concurrent
assertion with sequences. Only the lemmas that help an induction are written
once. make formal-sim runs both forms, and the RTL's own assertions, in
Verilator under random stimulus (40 runs of 2,000 cycles per harness), and
make formal-sim-team runs the same harnesses in the team's simulator. The
divergence table runs twice, once in the environment of its row proofs and
once in the looser one of its scheduling proof, where any event may come and
the table's own assertions are switched off, as they are in that proof. make
formal fails on a proof that fails, ends undecided or does not run, unless
``formal/known_failing.txt`` lists it, and on a simulation run of either kind
that reports an error or does not reach its end.

The sizes are two collectors for the arbiter (four banks, the package's age
limits and queue depths unchanged), four slices of two warp slots with two
CTA numbers for the gang manager, and two warp slots with PCs drawn from
eight instructions for the tables. The gang model places one gang or lone
warp at a time, initializes its members one by one with gaps, and frees slots
per CTA. The table model keeps one event per warp in flight, as the running
context does, and leaves out gangs and re-joins.

.. list-table::
   :header-rows: 1
   :widths: 16 54 16 14

   * - Proof
     - What it shows
     - Depth
     - Status
   * - coll_arb:prove
     - A read grant goes to the oldest pending request of its bank, and the
       bank's command in the next cycle is exactly that read. A bank gets no
       command in the two cycles after a scrub or the cycle after a partial
       write. Writes and scrubs come only from queued entries. A write queue
       more than half full is served within 5 cycles and any queued write
       within 21, and whatever the write queues hold, a scrub queue that is
       not empty sends a scrub within 20 cycles. A new scrub is refused
       exactly when its queue is full or a scrub of its bank is held, and a
       held scrub enters whenever there is room, oldest collector first.
       busy_o is high exactly while a scrub is queued, a command is
       in a bank, a bank is held or a scrubbed row is rewritten.
     - unbounded (PDR)
     - passes
   * - coll_arb:calm
     - With every write queue at most half full, a pending read of the oldest
       collector is granted within 8 cycles and a queued scrub within 20
       (its aging limit of 16 plus the bank's locks).
     - unbounded (induction at 12)
     - passes
   * - coll_arb:read_bound
     - Whatever the write queues hold, a bank's oldest read that has waited
       8 cycles gets the bank's next cycle that no locked sequence holds, and
       it is granted within 10 cycles. A read of the oldest collector, which
       can wait behind two more of its own sources in the same bank, is
       granted within 32 cycles.
     - unbounded (induction at 4)
     - passes
   * - coll_arb:order
     - Scrubs leave their queue in order, held scrubs included. The proof follows one scrub per bank, picked freely when it
       is queued, so it stands for every scrub.
     - unbounded (PDR)
     - passes
   * - coll_arb:busy_rewrite
     - busy_o stays high in the cycle in which a bank commits a scrub
       rewrite.
     - unbounded (PDR)
     - passes
   * - coll_arb:scrub_bound
     - With every request in bank 0 and an aging limit of 4, a queued scrub
       is granted within 32 cycles. The bound of a held collector (484
       cycles in the interface) is not proved, and only the collectors'
       assertion checks it in simulation.
     - unbounded (induction at 40)
     - passes
   * - gang:arb
     - An ordered-path grant goes only to a group whose member slices all
       request it with that slice set, whose warps are not dead, while the
       LSU is ready. A requesting group is granted within 13 cycles in which
       the LSU is ready, one grant for every other slot and slice set.
     - unbounded (PDR)
     - passes
   * - gang:table_apart
     - A warp shows joined only once every member of its placement has been
       initialized for its CTA, at the placed width. Until then its fetch is
       held, and never held and joined at once. A joined member whose threads
       run and whose CTA is not killed stays joined.
     - unbounded (PDR)
     - passes
   * - gang:table
     - The same, with a member's initialization allowed in its CTA's kill
       cycle.
     - unbounded (PDR)
     - passes
   * - diverge:bmc
     - Every row written back has disjoint split masks and parked lanes that
       cover the live threads, and never needs a ninth split or merge entry.
       A context load answers the event in flight of its warp, within 12
       cycles. An initialization loads split 0 with the live mask at the
       initial PC, and a loaded split runs only live threads. No table error
       is reported.
     - 14 cycles
     - passes
   * - diverge:sched
     - Every event of a warp leaves the write stage within 12 cycles, and the
       write stage never holds an event of a warp that has none in flight,
       whatever the row contains. The proof leaves the row contents out, so
       any placed warp may raise any event.
     - unbounded (PDR)
     - passes
   * - decode_gang:equiv
     - Decode's gang arbiter, which reads the slices' take only in the
       choice of the kind, loads the same slices with the same slot and
       leader in every cycle as a reference arbiter that masks its requests
       with the take before its round robins. The inputs are free, at the
       full 32 slots.
     - unbounded (PDR)
     - passes

The proof of the row contents stays bounded. Its state is the whole RAM row
with SECDED words, and 14 cycles take one to two minutes (each further cycle
about doubles that). They cover an initialization and two more events of
each warp, with the two warps interleaved, so back-to-back events of one
warp use the bypass from the write stage.

make formal takes 3 to 4 minutes on the shared machine with two proofs at a
time (2 minutes 52 seconds in the last run, about half of it in the random
runs). Each proof takes between 4 seconds and 2 minutes.

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Case
     - Test
     - Make target
   * - A narrow warp in eight splits reconverging at exit
     - case:eight_splits_exit; unit diverge eight-split programs
     - test-top, unit-diverge
   * - A ganged member taking a double-bit error
     - double_bit
     - test-top
   * - A barrier with exited threads
     - case:barrier_exit; case:barrier_exit@gang=2; unit
       diverge exit-before-barrier programs
     - test-top, unit-diverge
   * - Three same-bank sources colliding with a scrub write
     - unit collector same-bank scrub case: the three reads of one bank and
       the queued scrub of that bank in one cycle, the operands compared
       with the values written, and the scrubbed row compared with their
       codewords; scrub_same_bank at the top level with injected single-bit
       errors
     - unit-collector, test-top
   * - A full register-file write queue
     - unit collector fill phase, which aims INT, FMA and LSU writes and
       three-source reads at bank 0; rf_queue_fill and rf_queue_scrub at
       the top level come close but do not fill it
     - unit-collector, test-top
   * - A scrub while the collector is otherwise empty, which must keep the
       core from showing idle until the rewrite
     - unit collector idle-scrub case
     - unit-collector
   * - An AXI error on one piece of a coalesced load
     - case:sys_axi_piece; unit lsu directed case
     - test-top, unit-lsu
   * - A write channel held for 3,000 cycles while other warps loop on ALU
       and FMA work with a branch per trip
     - store_stall_loop
     - test-top
   * - AWREADY, then ARREADY, held low past the WATCHDOG limit
     - axi_stall_aw, axi_stall_ar
     - test-top
   * - Quiesce while a scrub is queued, then local reset
     - quiesce_scrub_reset
     - test-top
   * - Quiesce in four rounds while scrubs are queued, with and without
       writes open at the L2, polling the idle bit
     - quiesce_idle_scrub
     - test-top
   * - Lone branches, barriers and exits that take event credits beside
       ganged branches and barriers that claim them
     - lone_credits
     - test-top
   * - Quiesce with precise mode off after a failed load that later memory
       instructions follow
     - imprecise_axi_quiesce
     - test-top
   * - An instruction fill sent and answered with SLVERR under quiesce,
       then resumed or ended by a local reset
     - quiesce_fill_error
     - test-top
   * - Local reset with 64 reads outstanding
     - local_reset waits for at least four reads, not 64. Unit lsu reaches 64
       reads but resets with rst_ni. No test resets with 64 outstanding yet.
     - test-top, unit-lsu

Design review
-------------

The cases are those of the design review document.

.. list-table::
   :header-rows: 1
   :widths: 6 40 36 18

   * - Case
     - Failing case in short
     - Test
     - Make target
   * - 1
     - barrier overtakes a shared store
     - case:sys_prodcons; unit lsu barrier after conflicting stores
     - test-top, unit-lsu
   * - 2
     - held store lets a younger load read first
     - L1 ordering model; unit lsu store, load, store, load;
       case:mem_global@l2=wbp
     - model, unit-lsu, test-top
   * - 3
     - branch splits a gang before a load split decides
     - case:lsplit_branch (a divergent branch right after the split-check
       load), also @gang=2
     - test-top
   * - 4
     - report before the store is answered, late data in a new CTA
     - unit cta drain; case:sys_exit_reuse;
       case:sys_exit_store_err@l2=slow
     - unit-cta, test-top
   * - 5
     - divergence target on the wrong figure
     - case:sys_divergence reads both counters
     - test-top
   * - 6
     - a halting warp leaves its arrivals behind
     - unit cta barrier test (a halt takes its arrivals back)
     - unit-cta
   * - 7
     - imprecise memory and address faults
     - case:fault_axi_read, case:fault_axi_write, case:fault_smem_range,
       case:fault_misaligned
     - test-top
   * - 8
     - a queued scrub overwrites newer data
     - unit collector partial write racing a scrub; unit lsu shared scrub
     - unit-collector, unit-lsu
   * - 9
     - quiesce does not stop fetch
     - unit ras local reset, with and without CTRL.quiesce written during
       it; unit fe quiesce window; local_reset
     - unit-ras, unit-fe, test-top
   * - 10
     - a CTA that never fits blocks launch
     - unit cta oversized; launch_error
     - unit-cta, test-top
   * - 11
     - corrected records crowd out a kill record
     - unit ras four-free rule
     - unit-ras
   * - 12
     - a young gang starves behind older gangs
     - case:sys_fma_simd (no watchdog record); unit fe issue test
     - test-top, unit-fe
   * - 13
     - 16-register blocks waste the register file
     - unit cta occupancy; placement_33, placement_40, placement_64
     - unit-cta, test-top
   * - 14
     - stale L1 or I-cache lines after another agent writes
     - unit fe and unit lsu invalidate cases; no system test yet
     - unit-fe, unit-lsu
   * - 15
     - a held load installs a stale fill
     - L1 ordering model; unit lsu held-load case
     - model, unit-lsu
   * - 16
     - a faulting load already wrote its other pieces
     - unit lsu error on one piece
     - unit-lsu
   * - 34
     - ganged ordered instructions exempt from the ordered-path limit
     - unit fe issue test, ordered-limit case; store_stream_gang4
     - unit-fe, test-top
   * - 102
     - an instruction with no active lane waits behind a held one
     - unit lsu coalesce_no_lane_load and coalesce_no_lane_store
     - unit-lsu

Resets
------

The core has two resets: rst_ni, which resets everything, and the local reset
of CTRL.local_reset, which resets everything except RAS.

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Case
     - Test
     - Make target
   * - rst_ni alone, from a random initial state
     - the cta, collector and ras testbenches start from random flop values;
       case:sys_mixed@rand, case:sys_all_units@rand and
       case:partial_load@rand on seeds 1 and 5, the first two also on the
       two-slice build
     - unit-cta, unit-collector, unit-ras, test-top
   * - rst_ni in mid-traffic
     - reset_mid; unit collector, lsu, exec and ras mid-traffic resets
     - test-top, test-unit
   * - An access in the first cycle after rst_ni
     - reset_mid (APB read and launch); unit lsu access in the first cycle
       the input allows; unit exec requests in the first cycle after reset
     - test-top, unit-lsu, unit-exec
   * - Local reset alone
     - unit ras local reset sequence
     - unit-ras
   * - Local reset in mid-traffic
     - local_reset with reads outstanding on a slow L2
     - test-top
   * - An access in the first cycle after the local reset
     - local_reset launches a new CTA after the reset, but not in its first
       cycle. No test yet.
     - none

Gate-level simulation
---------------------

make gls runs the netlist of the two-slice build that make synth-reduced
writes (1,042,294 cells on this revision) in the simulator. The netlist is
read with the ASAP7 RVT cell models of the platform, without their timing,
and the macro models of ``syn/asap7/models``. Nothing of the RTL is compiled
except the package, which the testbenches use for the port types. There are
two runs, and the Gate-level runs section of the Tools document in ``tools/``
gives the simulator modes they use and their build times.

The first run puts the netlist into the C++ harness through a two-state,
Verilator-style build, with ``dv/tb/gsc_tb_gate.sv`` as its top, and runs
``case:sys_all_units@rand``. The FMA kernel of the lane-issue target,
sys_fma_simd, cannot serve here, because its CTA of 96 narrow warps never
fits the 32 warp slots of the two-slice build (the core and the model both
give LAUNCH_ERROR). sys_all_units is kept short, because the netlist runs at
about 300 cycles per second, but it goes through every unit: CTA launch,
fetch, decode, gangs of two, the collectors and register file, the INT, FMA
and SFU pipes, a divergent branch, shared stores and loads across a barrier,
global stores and loads through the L1 and AXI, exit and the completion
report. On the RTL it also runs in the two-slice list of make test, where
every register is compared. Around it the harness reads ID, CONFIG, the performance
counters and REC_STATUS over APB. The netlist keeps none of the observation
points, so this testbench passes zero widths for them to gsc_tb_init and the
harness switches to its ports-only checks:

* status and first error of every CTA, the error records and irq_o, and
  every memory word, against the reference model as in any case test,
* PERF_LANES against the sum of the model's retired counts, which holds
  when every CTA finishes OK.

Registers and retired counts per thread are not compared, so the kernel
stores every result it computes. Kernels with a performance figure, the
``sbe`` variant and the tests that are not ``case:`` runs need the
observation points and fail on this testbench. Two-state code has no X, so
every flop and macro starts from random values (the ``rand`` variant). We
checked once by hand that the run can fail, by turning one XOR cell of the
exec into an XNOR in a copy of the netlist. The test then reported wrong
memory words.

The second run starts the netlist from X in the four-state simulator, with
``dv/tb/gsc_tb_xreset.sv``. rst_ni falls before the first clock edge and
stays low for 16 cycles with the inputs idle. Then come 64 idle cycles, APB
reads of ID, STATUS, REC_STATUS and IRQ_STATUS, the launch of one CTA of
eight threads, a last read of REC_STATUS and 64 more idle cycles. The
testbench answers the CTA's instruction fills with EXIT in every slot, and
the CTA must report OK. From the first edge after reset on, the checker
``dv/tb/gsc_port_xcheck.sv``, bound to gsc_core_reduced, asserts in every
cycle that these outputs are known:

============ =====================================================
Port         Bits checked
============ =====================================================
cta_ready_o  the whole port
done_valid_o the whole port
axi_req_o    aw_valid, w_valid, b_ready, ar_valid, r_ready
apb_rsp_o    pready, pslverr
irq_o        the whole port
============ =====================================================

The same testbench with ``+skip_reset`` never lowers rst_ni, and make gls
requires the checker to fire there, so a checker that no longer sees X in
the netlist fails the target.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Run
     - Result
     - Make target
   * - case:sys_all_units@rand, seed 1
     - passed, 2,328 cycles in 10 s
     - make gls-test
   * - Reset from X, control outputs after reset
     - known in all 192 checked cycles
     - make gls-xreset
   * - Reset from X, CTA of EXIT instructions
     - reported OK after one instruction fill
     - make gls-xreset
   * - Reset from X without rst_ni
     - the checker fired, as required
     - make gls-xreset

Coverage
--------

The simulator counts no line or branch coverage, so we measure it with
Verilator. ``make coverage`` builds the full-size system simulator and the
unit testbenches that drive RTL (cta, collector, diverge, exec, fe, gang, lsu,
ras) again with ``--coverage-line --coverage-user``, runs the CI list and the
unit tests on them, and merges the counts with ``verilator_coverage``. Each
unit is built by its own make rule, with only the Verilator command changed.
The report lists every file of ``rtl/`` and the total, and lands in
``build/cov/report.txt``, with annotated sources in ``build/cov/annotated``.
The target fails when lines or branches of ``rtl/`` are under 90%, when a
cover point below is missed and not listed in ``dv/coverage/known_missed.txt``
with its reason, or when a build, a test or the data of a run is missing.

CI runs the CI list only once. With ``TOP_TEST_COVERAGE=1`` make test runs it
on the coverage build of the full-size simulator and keeps the counts in
``build/cov/data/top``, and make coverage takes them instead of running the
list again. It does so only when that run passed and is newer than the
coverage simulator, and otherwise runs the list itself. In the same way,
with ``UNIT_TEST_COVERAGE=1`` make test runs the unit testbenches of the
coverage report on their coverage builds, and make coverage takes a unit's
counts when that unit passed there and none of its sources has changed
since. The checks of a test are the same in both builds.

With two compiler jobs and two simulation
jobs, one run took 13 minutes on the shared eight-core machine: 3 for the
simulator build, 5 for the unit testbenches, which are built one after
another, and 4 for the system tests, which four simulation jobs bring under 3.
Under heavy load from other jobs the same run took 28 minutes. The coverage
simulator builds in about the time of the plain one, and a system test runs
1.2 to 2 times as long.

The figures count Verilator's coverage points. A line is covered when a point
on it, or on the statements it opens, was hit, which gives the same line count
as Verilator's own lcov export. A branch is each arm of an if or an
if-else-if chain (the implicit else of a lone if included), each side of a
``?:`` and each case item. Points are merged
over instances, so a line of a per-slice module is covered once any slice runs
it. Constants and constant functions of the packages carry no points and are
not counted. The two-slice list is not run, because on the two-slice build it
reached no line, branch or cover point that the CI list misses.

=================================== ===================== ============
Figure                              Result                Make target
=================================== ===================== ============
lines of ``rtl/``                   5,758 of 5,784, 99.6% coverage
branches of ``rtl/``                2,172 of 2,191, 99.1% coverage
cover points                        44 of 44 hit          coverage
=================================== ===================== ============

The least covered files are ``gsc_core.sv`` (93% of lines and 91% of
branches, because no test invalidates the caches), ``gsc_lsu_return_count.sv``
(93% and 88%) and ``gsc_lsu_smem.sv`` (97% and 97%). The annotated sources
show every missed line.

Exclusions are listed with their reasons in ``dv/coverage/exclusions.txt``,
and the report counts the points each one removes.

=============================== ================================================
Points                          Reason
=============================== ================================================
``rtl/exec/gsc_sfu_table.sv``   Generated table of SFU seed coefficients, one
                                case item per entry. unit-exec compares the file
                                with its generator and checks the SFU results
                                against the host, so an entry that no vector
                                selects says nothing of the logic.
Arms whose statement is a       Verilator 5.052 never counts such an arm as hit,
``return``                      even when the function returns through it (a
                                small check gives 0 for every item of a case of
                                returns and the true counts for the same case
                                written as assignments). These are the constant
                                tables of ``gsc_cta.sv`` and ``gsc_ras_log.sv``
                                and a few operand and status selects.
The flush of ``gsc_fifo.sv``    Every instance in ``rtl/`` ties ``flush_i``
                                low, so the flush cannot run in this design.
=============================== ================================================

The cover points are ``cover property`` statements in checker modules
(``dv/coverage/lib``), which ``dv/coverage/gsc_cov_bind.sv`` binds into the
RTL by signal name. Only the coverage build compiles them, so a renamed RTL
signal breaks make coverage and nothing else. ``dv/coverage/cover_points.txt``
lists every label, and a label that is not built fails the report as a miss.

.. list-table::
   :header-rows: 1
   :widths: 46 34 20

   * - Cover point
     - Cover property
     - Status
   * - Eight splits live in one narrow warp
     - eight_splits_live
     - hit
   * - A gang of two and a gang of four split, then re-joined at the
       reconvergence PC
     - gang_two_split_rejoined, gang_four_split_rejoined
     - hit
   * - A gang member leaving the gang at its exit
     - gang_member_left
     - hit
   * - 64 data reads and 4 fills outstanding on AXI at once
     - reads_64, reads_64_fills_4
     - hit
   * - 32 writes outstanding
     - writes_32
     - hit
   * - Every error class of the record table raised at least once
     - error_class_rf_corrected and one more per class, 18 in all
     - hit
   * - The error FIFO full, and a record dropped with the overflow count
       moving
     - error_fifo_full, record_dropped_overflow
     - hit
   * - A non-interrupting record held back by the four-free rule
     - four_free_hold
     - hit
   * - A full register-file write queue
     - rf_write_queue_full
     - hit (unit collector fill phase)
   * - All eight collectors of a slice busy
     - collectors_all_busy
     - hit
   * - Three same-bank sources and a scrub in one bank in one cycle
     - same_bank_sources_scrub
     - hit (unit collector case and scrub_same_bank)
   * - A 32-way shared-memory bank conflict and a broadcast
     - smem_conflict_32way, smem_broadcast
     - hit
   * - An MSHR merge and a full MSHR table
     - mshr_merge, mshr_full
     - hit
   * - All 16 barriers of the core in use
     - barriers_16_in_use
     - hit by case:barrier_all_ctas
   * - A barrier completing with exited threads
     - barrier_with_exits
     - hit
   * - A descriptor waiting in the staging register
     - descriptor_staged
     - hit
   * - A local reset and a quiesce with reads outstanding
     - local_reset_reads, quiesce_reads
     - hit
   * - A lone pick offered in a cycle with a gang load in the same slice
     - lone_pick_beside_gang
     - hit (unit fe issue test)
   * - A lone claim with no starving ready warp
     - stale_lone_claim
     - hit (unit fe scheduler claim test)
   * - A WATCHDOG and a BARRIER record
     - watchdog_record, barrier_record
     - hit

A barrier counts as in use while it holds arrivals. case:barrier_all_ctas
runs 16 CTAs of two narrow warps, and warp 0 of each waits at the barrier
while warp 1 spins. The three-source point needs a collector asking for three
operands in one bank while a scrub of that bank is queued. scrub_same_bank
gets there with single-bit flips in the rows of r0, r4 and r8 while every
FFMA reads all three. We checked the three points by running the new tests
(case:barrier_all_ctas, scrub_same_bank, case:rf_queue_fill and
rf_queue_scrub) alone on the simulator of make coverage-build, and every
point of the table above, lone_pick_beside_gang and stale_lone_claim among
them, is hit in a whole make coverage.

The full write queue is still missed. case:rf_queue_fill places 32 lone warps
whose even lanes write only bank 0 of their slice (every write a
read-merge-write) from the INT and FMA pipes and from loads, and
rf_queue_scrub adds a stream of scrubs of that bank. In slice 0 the slice
then issues 0.46 instructions per cycle and bank 0 takes 0.41 to 0.44 writes
per cycle (counted by hand from a ``gsc_sim --trace`` run, no make target),
so issue is held to the rate at which the queue drains, and the cover point
does not fire. A collector reserves its write queue entry before
it dispatches, which would explain this.

Mutants
-------

The table in ``dv/mutants`` holds 30 one-line faults drawn across the units'
RTL, at least half of them in control logic. Each row names the test that
must catch it, and its result column holds the outcome of the last recorded
run of make mutants.

Every row is killed today except rows 29 and 31, which are waived. The
known-issues document, under Mutant survivors, gives the reason and the
gaps that remain around the rows killed last.
