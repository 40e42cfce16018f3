Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it and read only the requirements and the plan. They worked concrete
cases through it and reported only faults they could show. A second reading of
the plan added cases 14 to 16, and the review of the move of the split and
merge tables into RAM added cases 17 to 21. The review of the containment
changes (tagged writebacks, freeing by presence, poison, the storage moves of
the LSU and the resets) added cases 22 to 31, and the review of the ordered-
path limit at issue added cases 32 to 37. The review of the load split added
cases 38 to 48. The plan's change that takes branches off the LSU input,
counts memory stalls apart and freezes the watchdog under memory backpressure
added cases 49 to 51, and the review of its design added cases 52 to 56. The
plan's change that gives check bits to the L1's line buffers, the MSHR target
rows and the stores' write data, stages error records in per-source holding
registers and stops the watchdog under quiesce added cases 57 to 60. The
review of the turns that lone warps and gangs take at the LSU-path share added
cases 61 to 65. That review read the rule after its first RTL had been
written, and the fixes of cases 61, 63 and 64 came after it. The turns of
gangs of four and pairs, written to fix case 65, were reviewed before their
RTL and added cases 66 to 71, and the registered starvation terms of those
turns added cases 72 to 74 in the same way. The review of one record source
per register-file bank added cases 75 to 77, and that of the I-cache tag write
built a cycle ahead added cases 78 and 79, both before their RTL. The plan's
change that never drops a scrub added cases 80 to 84, and the review of its
specification, before its RTL, added cases 85 to 91. The later change that
holds a collector only when its scrub is refused, not on every corrected read,
came after that review and has not been reviewed. Two mends were reviewed
after their first RTL and added cases 92 to 96: decode drops the queued
advance of a warp that is placed or killed, also in the cycle it is picked,
and the AXI master takes an instruction fill whose slot fetch allocated before
quiesce rose. The registers that cut the chains between units were reviewed
before their RTL and added cases 97 to 100 (decode and the schedulers) and,
for the coalescer's registered ready and the input's no-lane flag, which were
reviewed after their RTL, cases 101 and 102. The coalescer's piece queue was
reviewed before its RTL with no finding. The second round on those chains,
which lets decode decide each slice's take, reads the take last in the gang
arbiter and clears the schedulers' wait counts from a registered load, was
reviewed before its RTL and added cases 103 and 104. Each fix below is part of
the specification. The last column names the test or run that covers the case,
or says that none does yet. doc/known_issues.rst says which of these tests
fail today.

.. list-table::
   :header-rows: 1
   :widths: 3 32 7 32 26

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - st.shared, bar, ld.shared of another warp's word: the barrier
       overtakes the store and a released warp reads the old word
     - high
     - barriers leave the collectors in program order with memory
       instructions, and a warp arrives only when its barrier passes the LSU
       input
     - case:sys_prodcons; LSU unit test (barrier after conflicting stores)
   * - 2
     - st [x],1 then ld [x]: the held store lets the load's read go first
       and return the old value
     - high
     - requests ordered by age at LSU entry, reads wait for older writes,
       writes for older reads, held requests included
     - make model (l1_order); LSU unit test directed cases;
       case:mem_global@l2=wbp
   * - 3
     - ld then bra in a gang: the branch splits the gang before the load's
       hit and miss decide a load split
     - high
     - a joined gang issues no branch while an earlier load still waits for
       its L1 lookup
     - case:lsplit_branch, also @gang=2
   * - 4
     - st then exit: the report goes out before the write is answered; ld
       then exit: late data lands in a new CTA
     - high
     - every completion waits until nothing of the CTA remains in flight
     - gsc_cta unit test (drain); case:sys_exit_reuse,
       case:sys_exit_store_err@l2=slow
   * - 5
     - the 1.3x divergence target compared active lane issues, equal in both
       runs
     - high
     - the target compares lane utilization, active lanes over 8 times slice
       issues
     - the divergence target test, reading both counters
   * - 6
     - a warp halts on DECERR after its threads arrived at the barrier, which
       then releases early
     - high
     - a halting warp also takes its waiting threads out of the arrivals
     - gsc_cta unit test (halt while waiting)
   * - 7
     - memory faults imprecise by default, address faults imprecise in both
       modes
     - high
     - precise bit set at reset; a warp issues nothing after a memory
       instruction until address check
     - case:fault_axi_read, case:fault_axi_write, case:fault_smem_range,
       case:fault_misaligned
   * - 8
     - a queued scrub overwrites newer data or gives a double-bit lane valid
       check bits
     - high
     - every scrub is a locked read-correct-write done when granted
     - collector unit test (scrub races); LSU unit test (shared scrub)
   * - 9
     - quiesce did not stop fetch, so a local reset orphans a line fill
     - high
     - quiesce stops fetch and issue, so no new read or write starts, and
       reports quiesced only with nothing outstanding
     - RAS unit test (sequence, and CTRL.quiesce written during it); fetch
       unit test (quiesce window); top-level reset tests
   * - 10
     - a CTA that can never fit blocks the launch port forever
     - high
     - such a descriptor completes at once with LAUNCH_ERROR
     - gsc_cta unit test; launch_error
   * - 11
     - corrected-error records fill the FIFO and a later kill record is lost
     - high
     - non-interrupting records are kept only while more than four entries
       are free
     - RAS unit test (four-free rule)
   * - 12
     - a young ready gang waits past the watchdog limit behind older gangs
     - medium
     - a gang unissued for 64 cycles claims its slices
     - case:sys_fma_simd (no watchdog record); front-end unit test
   * - 13
     - 16-register blocks waste a quarter of the register file at 33 to 40
       registers
     - medium
     - registers allocated per row of four
     - gsc_cta unit test; placement_33, placement_40, placement_64
   * - 14
     - another agent writes memory that a finished CTA left in the L1 or
       I-cache; a new CTA reads the old data
     - high
     - descriptor flag invalidate clears the I-cache and the L1 before the
       CTA's first fetch, and fills in flight are neither installed nor
       merged
     - I-cache and LSU unit tests (invalidate); not yet at the top level
   * - 15
     - a load held behind an older store installs its fill after a younger
       store found nothing to invalidate, and a later load hits stale data
     - high
     - a store entering the LSU also marks every older read still held, and
       a marked read never installs its fill
     - make model (l1_order fails without the rule); LSU unit test directed
       case
   * - 16
     - a load that faults on one piece has already written its other pieces
       to the destination
     - high
     - each member's load pieces are collected and the register is written
       once, after every piece returned without error
     - LSU unit test (error on one piece)
   * - 17
     - a branch event of warp w waits behind two others when its CTA is
       killed, then loads the next split, and w issues after the kill on a
       row that may belong to the next CTA (a park queued before a halt does
       the same)
     - high
     - a kill or halt sets the warp's dead bit and drops its pending and
       in-flight events, an event of a dead warp writes nothing and loads no
       context, and the bit clears when the slot's initialization is queued.
       The unit reports per warp whether an event is pending (event_busy_o)
       for the CTA unit's drain
     - divergence unit test (a kill and a halt one cycle after a branch
       resolution, random kills and faults); the top-level drain waits for
       gsc_cta to read event_busy_o
   * - 18
     - a single-bit flip in a table row with parity only kills the CTA, so
       the single-bit injection target cannot be met
     - high
     - SECDED per 32-bit word of the row, the modify stage corrects, every
       event writes its row back (scrub), and a double-bit error kills the
       CTA
     - divergence unit test (single and double flips through the RAM hook);
       case:sys_prodcons@sbe
   * - 19
     - the not-taken split waits at the barrier, the taken split exits, no
       split is ready, and a release that readies only running contexts
       never wakes the stored split (also a release landing while the last
       arrival's event is queued)
     - high
     - with no ready split the event loads a waiting split as the context.
       Each CTA has an epoch bit that every release flips, and a waiting
       split is ready whenever its stored bit differs, compared in flops for
       the context and at the modify stage for the row
     - divergence unit test (barrier ahead of a merge point, releases one to
       ten cycles after the last arrival); case:barrier_exit
   * - 20
     - a flop rule that put the collectors' operand latches into a 1R1W macro
       would cap the three-source FMA at one per three cycles
     - high
     - buffers written at several entries per cycle or read whole stay in
       flops, the operand latches among them
     - case:sys_collector (collector stalls)
   * - 21
     - warp initialization read and checked a row left random by power-up or
       a kill, so the first CTA in a slot could be killed at launch
     - medium
     - initialization writes the whole row without reading it
     - top-level tests from a random initial state (case:sys_mixed@rand)
   * - 22
     - a gang of four issues st [r2], r3 with a double-bit error in member
       1's r3; member 1 drops its copy, the other three wait for a grant
       that never comes, their presence never drops and the CTA is never
       freed
     - high
     - a dead CTA's collectors are freed with their reservations and
       ordered requests, and the gang arbiter never grants a dead CTA's
       group
     - gang_dbe_store, gang_dbe_branch, gang_dbe_shfl (failing, see the
       known issues); collector unit test (withheld grant freed by the
       kill)
   * - 23
     - add r3 with a double-bit error in r1 then exit: the exit leaves
       first, presence drops, and a late kill either misses the report or
       sets the dead bit of the next CTA in the slot
     - high
     - the unit that found the error keeps the warp's presence up until the
       CTA's dead bit is set, and gsc_cta takes a kill in every phase until
       the CTA is freed
     - poison_exit
   * - 24
     - a kill leaves the poisoned register pending, so quiesce never
       reports quiesced, and a local reset waits for threads that never
       exit
     - high
     - decode clears a warp's pending bits when its CTA dies or is freed,
       the idle bit comes from presence, and ABORTED reports go out once
       quiesced
     - kill_quiesce, halt_quiesce, local_reset_64
   * - 25
     - CTA A's store is held behind its own older read when A is killed;
       the dropped store never answers, so CTA B's younger read of the line
       waits for ever
     - high
     - a dropped store retires from the write table as if answered, with no
       record
     - kill_held_store; LSU unit test (kill with stores held behind AW and
       W backpressure); make model (l1_order finds a read that waits for
       ever without the retirement)
   * - 26
     - a warp waits on a fill when its CTA is killed; the slot is placed
       again and the fill's SLVERR halts the new CTA's warp
     - high
     - a warp initialization clears the warp's fill wait, and a fill wakes
       or fails only warps still waiting
     - kill_fill (failing, see the known issues)
   * - 27
     - a double-bit error in gang 0 while later gangs of the CTA are still
       placed: warps initialized after the kill run the dead CTA's code,
       and a half-formed gang joins the next CTA
     - medium
     - placement stops at the kill, decode refuses issue to warps of a dead
       CTA, and a gang closes on the member list of its initialization
     - poison_early; case:gang_partial;
       gang unit test
   * - 28
     - two loads merged in one MSHR need two writes of one lane's return
       RAM in the fill cycle
     - medium
     - each lane's return RAM takes at most one write per cycle, and
       waiting pieces are written one per cycle
     - LSU unit testbench (load traffic with merges and hits under misses)
   * - 29
     - return RAM rows left random by power-up are checked whole and kill
       the first CTA; a double-bit error in the return RAM writes a bad
       value with fresh check bits
     - medium
     - ECC is checked only on the lanes a load wrote, and an uncorrectable
       lane writes nothing and kills the CTA
     - case:partial_load@rand; LSU unit test (single and double flips in a
       return row)
   * - 30
     - a killed CTA's store that has sent its AW returns SLVERR after the
       kill and halts a warp already counted as killed, so the live count
       wraps
     - low
     - gsc_cta ignores exits, halts and arrivals of a dead CTA, with an
       assertion that the live count never wraps
     - kill_store_error
   * - 31
     - with RAS behind its own synchronizer, an APB write in the first
       cycle after rst_ni is either refused or lost
     - low
     - PREADY stays low while RAS is in reset, and the interface gives
       cycle 4 as the first in which APB answers
     - reset_mid, reset_mid_64
   * - 32
     - with the ordered-path limit, held heads counted as not eligible
       would remove 4,800 stall cycles per slice from the figure without
       saving a cycle
     - high
     - a held head stays eligible; cycles with free collectors but only
       held heads are counted apart as holds, and both figures are given
     - case:sys_collector (both counters printed)
   * - 33
     - held heads counted as not ready hide starvation from the watchdog
       and the 64-cycle claim, and a young warp waits past the watchdog
       limit
     - high
     - a held head counts as ready for the watchdog and the claim, and
       starving warps take turns round robin
     - case:sys_collector (no watchdog record); case:store_scatter@ctas=16
       (failing, see the known issues)
   * - 34
     - ganged ordered instructions exempt from the limit fill every
       collector, and lone warps of another CTA starve
     - medium
     - a gang's ordered instruction also needs every member slice below the
       limit, with the same claim
     - unit fe ordered-limit case; store_stream_gang4
   * - 35
     - a looping warp's branch waits for an ordered slot behind stores, so
       the freed collectors stay idle
     - medium
     - not built; branches still need the LSU input to be ready
     - none
   * - 36
     - the throttle's budget assumed a four-entry LSU input
     - low
     - the specification restates the budget with the two-entry input
     - not a test; doc/microarchitecture.rst
   * - 37
     - the stall figure's ratio and interval were not defined
     - medium
     - the figure is collector stalls over slice issues, both summed over
       slices from the performance counters
     - case:sys_collector reads both counters over APB
   * - 38
     - an AXI error on a split-check load halts one member when another
       member's line was warm (split) and both when it was cold, so the
       halted set depends on the cache
     - high
     - in precise mode a split-check load faults per member, split or not:
       the members with a lane in a failed line halt at the load and every
       other member's part is written back; imprecise mode halts the group
     - case:sys_lsplit_fault, sys_lsplit_fault_shfl,
       sys_lsplit_fault_bra (warm and cold lines, leader and other member,
       also @gang=2); case:sys_axi_piece, also @gang=4; unit lsu AXI
       error cases
   * - 39
     - a fault, a store or a load between members inside the split region
       halts or orders differently from the joined gang
     - high
     - a load-split member parks at its next ordered-path instruction
       (memory, shuffle, barrier, branch, exit), at an invalid instruction
       and at a fill error, so the split region holds only INT, FMA and SFU
       work
     - case:sys_lsplit_misaligned, sys_lsplit_store_err (also
       @gang=2), sys_lsplit_invalid, sys_lsplit_fill; unit fe decode
       load-split testbench
   * - 40
     - a member that halts while its gang is joined leaves the gang's head
       unissuable, and a halted leader drops the gang's buffered pair
     - high
     - the load-split re-join waits until every live member is parked with
       an empty buffer and nothing pending, and decode treats a halted
       member of a joined gang like an exited one
     - case:sys_lsplit_fault_shfl, sys_lsplit_fault_bra;
       case:sys_branch_leader_fault, also @gang=2; unit diverge re-join
       cases
   * - 41
     - a decision that arrives after a kill, or reaches a new CTA in the
       same slots, is taken by the wrong load
     - medium
     - the LSU drops a killed load's tally and keeps the CTA busy until the
       decision is sent or dropped, and the divergence unit takes a
       decision only for a member that issued a split-check load
     - lsplit_kill_4, lsplit_kill_2, lsplit_kill_reuse; unit lsu
       kills around a split-check load; unit diverge decision latch with
       kill and halt
   * - 42
     - the load return keeps one piece count and one error per
       instruction, so members cannot finish on their own
     - medium
     - a piece count and an error flag per member, one writeback and one
       pass per member, the slot freed when every member has finished
     - unit lsu (pieces shared by two members, errors on two
       members, a double-bit flip in a waiting member's row)
   * - 43
     - a piece that stalls in the L1 has no first outcome, so the decision
       could wait for a fill
     - low
     - a piece counts as a miss at its first lookup, stall and replay
       included
     - unit lsu (every MSHR taken, a fifth merge)
   * - 44
     - the fetch stop after every split-check load costs issue rate, and no
       measured kernel has ganged loads
     - medium
     - only loads with lanes in two or more members are marked, and a kernel
       with ganged loads is measured with the policy bit set and clear
     - case:perf_fma and case:perf_fma@lsplit=0 (0.974 and
       0.973 of peak)
   * - 45
     - a stop-PC park at the decision would mix the two re-joins
     - low
     - the decision never parks, and an assertion checks that no member has
       a stop PC when a split-check load issues
     - the assertion in gsc_diverge, in unit-diverge and every
       top-level test
   * - 46
     - a parked member shown as waiting at a barrier lets the CTA be killed
       as stuck
     - low
     - a load-split park is never blocked and never ready for the watchdog
     - case:lsplit_barrier, also @gang=2 (the other gangs already
       wait at the barrier)
   * - 47
     - counting splits per member counts each split two to four times
     - low
     - PERF_LSPLITS counts each decision with a split once, in the LSU
     - every load-split test compares PERF_LSPLITS with the
       model's count, and reads zero with the policy clear
   * - 48
     - the load split is not covered by the same-PC invariant of gangs
     - low
     - assertions: no ganged issue while a member is load-split, the two
       split flags never both set, one PC and empty buffers at the re-join
     - the assertions in gsc_diverge, in unit-diverge and every
       top-level test; the formal gang proofs leave the load split out
   * - 49
     - barrier arrivals of three gangs pass the LSU input at t, t+1 and t+2 while
       branch groups granted without the LSU reach the divergence unit at
       t and t+1, so two resolutions meet at one slice's event input, the
       one-entry skid is full and a resolution is lost; branch-dense gangs
       can also starve initializations and re-joins
     - high
     - at most one resolution per slice per cycle enters the event input: branch,
       barrier and exit groups take an event credit of every member slice,
       and parks, initializations and re-joins go ahead after a bounded
       wait
     - unit-diverge (a resolution, a barrier arrival and an initialization
       offered in every cycle); case:branch_barrier_scatter
   * - 50
     - the L2 holds AWREADY low, the write table fills, the LSU input closes and
       every warp waits on memory, so no warp is ready, nothing is
       recorded, and quiesce and local reset wait forever; a starvation on
       the ordered path would also be hidden if the claim used the
       watchdog's notion of ready
     - high
     - a warp's watchdog count freezes while its head is held by memory
       backpressure and clears only on issue, the starvation claim still
       counts held heads, and an AXI request waiting for its handshake, or
       a transaction unanswered, for the watchdog limit raises an
       AXI_STALL record and the interrupt
     - case:axi_stall_aw, case:axi_stall_ar; case:store_scatter@ctas=16 with no
       record; case:watchdog_fires
   * - 51
     - a gang of four cannot issue because a lone warp fills slice 1's
       collectors, and only slice 1 counts a stall while slices 0, 2 and 3
       issue nothing with free collectors
     - medium
     - a ganged head blocked by a missing collector or a full share in any member
       slice counts a stall in every member slice, and the figure is
       stalled slice-cycles over slice issue cycles
     - the issue testbench's gang stall case (unit-fe); case:sys_collector and
       case:sys_collector@sbe
   * - 52
     - a gang whose slice-1 member has exited branches five times: each grant
       takes a credit in slice 1, but the member presents no running lane,
       so no entry is made and no credit returns; slice 1 reaches zero
       credits and the gang's claim then blocks every branch, barrier and
       exit of slices 0 and 1 with no record
     - high
     - every member slice of a granted event group makes exactly one entry at
       presentation, a void one when its lanes are empty, its warp is not
       running or dead, or its CTA differs, and every entry returns its
       credit; an assertion checks it
     - unit-diverge (presented entries against returned credits per slice);
       case:gang_exit_loop and case:gang_exit_loop@gang=2 (eight ganged
       branches after a member exited), with the core's credit assertion
   * - 53
     - a barrier or exit group holds the credit claim while the LSU input is
       closed by a store stream, so for about 100 cycles (or for an AXI
       stall) no branch in the claimed slices is granted, and a branch
       waits for the LSU after all
     - medium
     - a credit claim reserves one credit in each claimed slice instead of
       blocking other event groups, and the claim's count moves only in
       cycles in which the claimant meets every condition but credits
     - the gang testbench's claim case with the LSU input closed after the claim
       (unit-gang)
   * - 54
     - a warp's split A is presented at the barrier and waits behind a scattered
       store at the LSU input, its split B then halts on an invalid
       opcode, and A's arrival is still counted when it passes the LSU
       input, so the barrier releases before a live warp has arrived
     - medium
     - arrivals of a warp that has halted are ignored (a halted bit per warp
       slot, cleared at the slot's next initialization, per member slice
       for gangs)
     - unit-cta (a late arrival after a halt)
   * - 55
     - a gang holds the share claim in a slice while AXI is stalled, and a lone
       warp's store head held by that claim alone keeps counting for the
       watchdog and raises a WATCHDOG record beside the AXI_STALL record
     - low
     - a lone head held by the claim of a gang whose own head is held by memory
       backpressure is itself held by memory backpressure
     - case:axi_stall_aw and case:axi_stall_ar, which allow no WATCHDOG
       record; no unit test holds a lone head behind a gang's claim under
       backpressure
   * - 56
     - a void entry and a valid resolution leave the event queue in one cycle,
       but the one-bit credit return gives back one credit, so four such
       kills leave the slice without credits
     - low
     - exactly one entry leaves a slice's event queue per cycle, void or not
     - unit-diverge (void entries under a kill with resolutions queued); the
       core's credit assertion
   * - 57
     - CTAs 3 and 7 merge loads of one line into one MSHR, the target row of
       CTA 3 reads with a double-bit error and the row of CTA 7 is clean, and
       a CTA mask kept per MSHR kills CTA 7 as well
     - high
     - each target row keeps its CTA number in flops beside it, and only that
       CTA is killed (nothing if it is already dead); the other targets of
       the MSHR are served
     - target_dbe (a second CTA merged into the MSHR completes), unit-lsu
       (two CTAs merged into one MSHR)
   * - 58
     - a register-file source holds a corrected record, the mover takes two
       other records, and in the next cycle the same source finds a consumed
       double-bit error, which counts as overflow while the FIFO still has
       its reserved entries
     - medium
     - interrupting records move first and replace a waiting
       non-interrupting record of their source, and every place that can
       find an error in a cycle has its own source
     - unit-ras (corrected records of two sources in every cycle for 100
       cycles beside a double-bit kill), record_staging
   * - 59
     - a watchdog count frozen by quiesce and never cleared by issue carries
       into a slot that a local reset or a kill freed, giving a false record
       for the next warp or hiding a real hang
     - medium
     - cycles under quiesce do not count, and the count clears on issue, on
       the slot's initialization and on local reset
     - watchdog_quiesce, watchdog_reset, unit-fe (a quiesce window in the
       issue testbench)
   * - 60
     - a store's write data is read beat by beat for the W rate, beat 0 goes
       out clean and beat 1 has a double-bit error, so zero strobes on beats
       1 to 3 still leave beat 0 written in the L2
     - low
     - a piece's write data is read and checked whole before its AW goes
       out, so an uncorrectable piece never reaches the L2, is retired as if
       answered, and its CTA is killed
     - wdata_dbe, wdata_dbe_gang4, unit-lsu
   * - 61
     - after a quiesce of 64 cycles or more the shares are empty, and four
       starving gangs of four enter slice 1 one per cycle ahead of a starving
       lone store, because a lone claim was raised only by a held head
     - low
     - a starved lone LSU-path head also raises the lone claim when a gang's
       LSU-path instruction enters its slice while it waits
     - unit-fe (quiesce_turns of the issue testbench)
   * - 62
     - two claiming gangs of four share slice 3, and the turn given to the
       gangs in slice 1 is used by the second gang, so the first waits for
       two lone stores in slice 1; the turn also lapses in a cycle in which
       one member slice cannot take the gang
     - low
     - the bound of a claiming gang is stated as one lone LSU-path
       instruction per member slice for every claiming gang ahead of it in
       the urgent round robin, plus one for a lapsed turn
     - none yet
   * - 63
     - the only starved lone warp of slice 1 raises the lone claim and its
       CTA is then killed; the rule ended the claim only when a lone
       LSU-path instruction entered, so slice 1 would show its share full
       forever
     - medium
     - the lone claim also ends when no starved lone LSU-path head is left
       in the slice (the RTL did so already)
     - unit-fe (lone_claimant_killed of the issue testbench)
   * - 64
     - a pair is held only by a lone claim raised from a gang-claim hold,
       and the rule's reason for counting it as a full-share hold (the claim
       lasts until the share has room) is wrong, and the watchdog section
       said that a hold by a claim never counts
     - low
     - the lone claim lasts until the starved head is picked; the watchdog
       section says that a gang head held only by a lone claim counts as
       held by a full share
     - the issue testbench's memory-stall and watchdog cases (a lone claim
       from a gang-claim hold is not among them)
   * - 65
     - pairs stream scattered stores in slices 0 and 1 and 2 and 3, a gang of
       four claims, and each half's share opens for one cycle at a different
       time and is refilled by an urgent pair in that cycle, so the gang of
       four waits until the pair streams end, with its watchdog count frozen
     - medium
     - while a gang of four has starved, decode holds the LSU-path heads of
       the pairs, and after each LSU-path instruction of a gang of four the
       pairs of a half with a starved pair have the next turn, which holds
       the gangs of four (pair_turn_q)
     - unit-fe (four_beside_pairs of the issue testbench)
   * - 66
     - slice 3 has no free collector for 400 cycles, a gang of four with a
       store starves because slice 3 cannot take it, and its hold of the
       pairs keeps the pair of slices 0 and 1 out although those slices
       have room; the held pair then claims slices 0 and 1, and a lone
       claim in slice 3 that cannot end while its stage waits also makes
       the gang of four claim slices 0 to 2, so lone warps there reach the
       watchdog limit
     - high
     - a slice is stalled once its issue stage has waited 64 cycles for a
       free collector of the slice (a count in gsc_sched); a gang with a
       stalled member slice does not claim, and a gang of four does not hold
       the pairs while a slice is stalled; the gang's own hold is
       unchanged; the bounds hold from the end of the stall plus one drain
       of the member shares
     - unit-fe (stalled_slice of the issue testbench)
   * - 67
     - a gang of four held only by the pairs' turn has starved and claims
       all four slices while the pair waits about 30 cycles for a collector,
       so slices 2 and 3 each let one lone store in and then hold every lone
       LSU-path head until the gang of four goes in
     - medium
     - a gang claims only while its head is held by the limit of a member
       slice (a full share or a lone claim), read from its hold flop and the
       registered limits (ord_full_q)
     - unit-fe (turn_without_claim of the issue testbench)
   * - 68
     - the watchdog and the performance events count every hold of a gang
       head by another gang as a full-share hold, and a lone head held by
       the claim of such a gang as memory backpressure
     - low
     - a gang head held by another gang counts as held by a full share only
       while the holding gang is held by the limit of a slice that is not
       stalled; a head held only by the pairs' turn or by a stalled slice
       counts as held by a claim
     - unit-fe (turn_counts_as_claim of the issue testbench)
   * - 69
     - three stated bounds do not hold as written: a starved lone head that
       raised the lone claim before a gang began to claim also goes first;
       a lapsed turn lets every lone LSU-path head in until the shares are
       full, not one; and the claim was said to last until the gang issued
       where it ends once the gang is no longer held
     - low
     - a claiming gang waits for at most k + 1 lone LSU-path instructions
       per member slice; during a lapse lone LSU-path instructions enter
       freely until the shares are full; the claim lasts while the limit of
       a member slice holds the gang
     - unit-fe (claim_counts of the issue testbench)
   * - 70
     - the assertion of the registered gang hold compares the flop with the
       head and the registered limits alone, which the holds between gangs
       break
     - low
     - gsc_decode_issue asserts the hold of a gang of four against the head,
       the registered limits and the pairs' turn, and the hold of a pair
       against the head, the registered limits of its slices, four_starved_q,
       its half's turn and stalled_q
     - unit-fe and the top-level tests (assertions)
   * - 71
     - most of the stated bounds of the turns between gangs of four and pairs
       are not checked by any test
     - low
     - none needed in the specification
     - unit-fe (fours_and_pairs_turns of the issue testbench)
   * - 72
     - with the starvation of each gang registered for the turns, a gang of
       four starves in cycle n while pairs of slices 0 and 1 stream stores,
       and a pair store enters in n and another in n + 1, so two pair stores
       go ahead of the hold where the rule allows one
     - low
     - for the turns a gang counts as starved from the cycle after its
       scheduler's flag rises, the counts of the turns start in that cycle,
       and the specification states that counted from the flag each can be
       one higher
     - unit-fe (turns_after_the_flag of the issue testbench)
   * - 73
     - two gangs of four have starved, a pair of slices 0 and 1 starves in
       the cycle in which the first is handed a store, the pair is not seen
       yet so its half gets no turn, and the second is handed a store in
       the next cycle, so two gang of four stores go ahead of the pair where
       the rule allows one
     - low
     - as in case 72
     - unit-fe (turns_after_the_flag of the issue testbench)
   * - 74
     - the registered starvation terms of the turns come out of a random
       initial state set for a gang that is not placed, and hold the pairs
       for a cycle after reset
     - low
     - the registered terms are control state on the core reset, rst_ni
       and the local reset
     - top-level runs from a random start (case:sys_mixed@rand) with the
       assertions of the turns on
   * - 75
     - with one record source per register-file bank, the unit layout of
       gsc_ras still gets the old source count as a parameter, so the
       layout and its equivalence check cover a RAS that is not the one in
       the core
     - medium
     - the layout's source count is the expression of gsc_core, and the
       defaults of gsc_ras and its log carry it too
     - make pnr (gsc_ras laid out with 41 sources)
   * - 76
     - an FFMA of one lone warp reads two double-bit errors, in banks 1
       and 2, in one cycle, so both banks kill the same CTA and the
       specification does not say which record becomes its first error
     - low
     - every read gives its record, and the first error is the record of
       the lowest slice, then of the lowest bank
     - make test-top (dbe_two_banks, dbe_two_slices_gang4)
   * - 77
     - the microarchitecture's list of error sources, the verification
       table and the known issues still describe one record path per
       collector
     - low
     - the documents name one source per bank of each slice
     - none needed
   * - 78
     - an I-cache fill has SLVERR on beat 0 and DECERR on beat 2, and its
       last beat comes right behind beat 2, so a tag write formed a cycle
       ahead could record a different response than the fill slot holds
     - low
     - one function forms the slot's response for both, keeping the first
       error of the line, and the interface states which response an
       AXI_FILL record carries
     - unit-fe (the I-cache test's mixed error lines, with an assertion
       that the entry equals the slot)
   * - 79
     - the tag array's write timing, the winner of an invalidate or a
       parity drop beside the last beat, and the victim rule for a way
       held by a fill are written nowhere, and a cancelled fill's write
       changes
     - low
     - the microarchitecture's fetch section states the four outcomes and
       that a cancelled fill writes nothing, and an assertion checks that
       no two valid fill slots hold one way of a set
     - unit-fe (assertion)
   * - 80
     - a burst of corrected reads fills a bank's scrub queue, later scrubs
       are dropped, and their rows keep the upset until read again, so a
       second upset there becomes uncorrectable
     - high
     - no scrub is dropped: a corrected register read holds its collector
       until its scrub is queued, and a shared load scrubs the words it
       corrected before it writes back
     - unit-collector (bank_burst_one_pass); unit-lsu (smem_scrub_burst);
       make test-top (scrub_burst_rf, scrub_burst_smem)
   * - 81
     - I1 reads r5 with a single-bit error while the scrub queue is full and
       replays the read after I2 has written r5, so I1 gets I2's value
     - high
     - the collector keeps the corrected operand and retries only the scrub
       enqueue, so a register is read once for an instruction
     - unit-collector (held_scrub_write)
   * - 82
     - an overflow sweep that runs only in unclaimed bank cycles never reads
       a row while a loop claims every cycle of the bank
     - high
     - no sweep is built, because no scrub is lost
     - none needed
   * - 83
     - a divergent loop keeps a bank's write queue over half full, so aged
       scrubs and a held collector wait as long as the loop runs
     - high
     - a read or scrub that has waited its limit goes ahead of a write queue
       over half full, which cannot overflow because dispatch reserves its
       slots, and the interface states the bounds
     - unit-collector (held_scrub_bounds); make formal (coll_arb proofs)
   * - 84
     - a sweep reaches never-written storage of a new placement and records
       a false error
     - medium
     - no sweep is built
     - none needed
   * - 85
     - a queued scrub of a freed CTA's row reads the row before the next
       CTA's clear and writes the old data back after it, so the new CTA
       reads another CTA's value
     - high
     - a scrub writes its row only while the row's valid bit is still set
       and no clear reaches it in the rewrite cycle, and never sets the bit
     - make test-top (scrub_clear)
   * - 86
     - the register-file text frees a dead CTA's collector six cycles after
       the kill, which would drop a held scrub
     - medium
     - a dead CTA's collector is freed only once no read is in flight and
       it holds no scrub
     - the collectors' assertion that no collector leaves while it holds a
       scrub, in every simulation; no test kills a CTA while a collector
       holds
   * - 87
     - a store whose data read is corrected with the queue full leaves on
       the ordered path and takes its held scrub with it, and a gang's
       members could leave apart
     - low
     - a collector with a held scrub raises no ordered-path request, also
       in the cycle in which a corrected read returns
     - the same assertion, which also covers the ordered path
   * - 88
     - the bank's drain rate under aged scrubs is given as one write less
       per scrub, but an aged scrub takes three bank cycles
     - low
     - the text gives two writes less per aged scrub
     - none needed
   * - 89
     - the wait of a held collector under a 64-cycle scrub limit is given as
       1,634 cycles, where the stated formula gives 1,636
     - low
     - figure corrected
     - none needed
   * - 90
     - the interface gives a corrected read an RF_CORRECTED record even when
       the read also has a consumed double-bit lane, and a scrub beside a
       partial write corrects lanes that hold double-bit errors
     - low
     - one record per read, of the first class found, and double-bit lanes
       stay raw
     - unit-collector (existing record cases)
   * - 91
     - the arbiter proofs and the known issues still state the old grant
       order and the dropped scrubs
     - low
     - proofs and documents follow the new order
     - make formal (coll_arb proofs)
   * - 92
     - an old lone warp's advance still waits in decode when its slot is
       placed again as a gang leader; if a member were initialized before
       the leader, or a leader's advance moved the members of a gang still
       forming, the old advance would move a new member's context PC before
       its initialization event read it
     - low
     - neither can happen: a gang's leader is initialized first and the
       members follow one per cycle, and a warp counts as joined only once
       every member is initialized; both are stated and asserted
     - unit-diverge (the slot reuse testbench: gangs of two and four placed
       leader first and last with 0 to 8 cycles between members)
   * - 93
     - the known issues described the divergence unit's check as "no advance
       reaches a context that is not ready", but an advance that its
       resolution overtook legally reaches a context that owes it
     - low
     - the text describes the check that runs (an advance finds its context
       ready or owed)
     - none needed
   * - 94
     - "a request taken in before quiesce rose counts as started" gives a
       fill to a miss selected before quiesce and looked up after it, which
       fetch does not allocate, and denies a load issued before quiesce that
       reaches the LSU after it
     - low
     - the gates decide: an instruction issued before quiesce rose, and a
       fill whose slot was allocated before then, are sent and answered
     - unit-fe (a miss met by quiesce from its select on); make test-top
       (quiesce_sweep, local_reset_sweep and their gang and barrier forms)
   * - 95
     - nothing said whether a local reset's own quiesce follows
       CTRL.quiesce written during the sequence, or what the gates do after
       it when CTRL.quiesce stays set
     - medium
     - the local reset keeps the gates closed while CTRL.local_reset reads
       1, whatever CTRL.quiesce holds, and they then follow CTRL.quiesce
     - unit-ras (local resets with CTRL.quiesce written 0 in each step, or
       left at 1)
   * - 96
     - a fill started before quiesce and answered with SLVERR under it
       gives no record until a warp fetches the line, and a local reset
       before resume discards it with no record, count or interrupt
     - low
     - the interface states the outcome, and the known issues list it
     - make test-top (quiesce_fill_error)
   * - 97
     - with the gang claim taken from the scheduler's raw starvation flag, a
       lone warp starving at a leader slot could claim all four slices for
       a gang that does not exist, and hold the lone stores of the other
       slices
     - high
     - decode masks every claim with its own gang readiness, the document
       says so, and an assertion checks that a claim comes from a joined,
       ready, starved gang
     - unit-fe (lone_at_leader in the issue testbench)
   * - 98
     - the assertion that the gated pick never meets a gang load held by
       construction, and nothing compared decode's issue updates with the
       stage loads of the schedulers
     - medium
     - decode checks that every issue update of a slice matches that
       slice's stage load and slot a cycle later; cover point of a lone pick
       offered beside a gang load
     - unit-fe (load-split testbench with a stage model,
       lone_pick_beside_gang)
   * - 99
     - the rule said issue timing was unchanged, yet a starving warp that
       loses its readiness without issuing still claims its slice for a
       cycle, which costs a gang of four the cycle in all four slices
     - low
     - the text gives that case and its cost
     - unit-fe (tb_sched_claim: one stale cycle for a kill, a halt and a
       dropped head)
   * - 100
     - the lone pick's round trip through decode left no margin at the slow
       corner by the rule's own stage delays
     - medium
     - copies of the head valid flags and of the heads' ordered flags for
       the pick; the remaining chain is listed
     - make pnr-assembly
   * - 101
     - the text said one-piece instructions leave the coalescer's waiting
       entry empty, which fails while the L1 stalls
     - low
     - the text holds it only while the L1 takes a piece every cycle
     - unit-lsu (stall cases)
   * - 102
     - the text said every instruction that arrives while another is held
       waits, but an instruction with no active lane is taken and dropped in
       its arrival cycle
     - low
     - the text says such an instruction never waits
     - unit-lsu (coalesce_no_lane_load and coalesce_no_lane_store: a
       split-check load of a pair and a lone warp's store, each with no
       lane, behind a held instruction of 32 pieces)
   * - 103
     - with the take applied only at the gang arbiter's end, the
       alternation flag and the choice of the kind would read gangs whose
       slices cannot take: a gang of four and pair 0 ready, slice 2 busy,
       the pair loads but the flag moves, and in the next cycle the gang
       of four goes ahead of the pair
     - medium
     - the take enters the choice of the kind: a gang of four counts only
       while all four slices take and a pair only while both its slices
       take, and the flag moves only when both kinds have a candidate after
       the take
     - make formal (decode_gang:equiv, the arbiter against a reference that
       masks its requests with the take); unit-fe (kind_alternation of the
       issue testbench)
   * - 104
     - the take read "empty or leaving", and leaving excludes a killed
       stage, so a slice whose staged instruction is killed with a free
       collector would lose the kill cycle and the kill match would return
       to the take
     - low
     - the take is "empty, or go_i set", so such a slice takes in the kill
       cycle, and only a killed stage without go_i waits a cycle
     - unit-fe (tb_sched_claim: a staged instruction killed with go_i low
       and with go_i set; kill_in_stage of the issue testbench); gsc_sched
       asserts the take against its stage and go_i
