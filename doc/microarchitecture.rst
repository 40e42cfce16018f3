Microarchitecture
=================

Greta-SC is one SIMT shader core built from four slices of eight lanes. Each
slice holds 32 narrow warps of eight threads, so the core keeps 128 warps
(1,024 threads) resident. A gang binds two or four narrow warps of one CTA,
one per slice at the same warp slot, and issues them as one 16- or 32-wide
instruction. Everything runs on one 400 MHz clock. The reduced build used for
place and route has two slices of 16 slots and keeps every other size, so it
forms gangs of two at most.

.. code-block:: text

       work distributor                                APB    irq
             |                                           |     |
         gsc_cta ---- warp init ----+               gsc_ras (registers, records,
             |                      |                counters, quiesce, local reset)
   +---------+----------+           |
   |                    v           v
   |   gsc_diverge --> gsc_ifetch --> gsc_decode --> gsc_sched x4
   |     ^   ^  gsc_gang   |              ^               |
   |     |   |     |       | fills        | scoreboard    v
   |     |   +-----+-------+--------------+------- gsc_collector x4 <--> gsc_regfile x4
   |     |  branch, exit   |                           |       ^
   |     |  (ordered path) |                           v       | writeback
   |     |                 |                       gsc_exec x4 +
   |     |                 v                                   |
   +-----+------------- gsc_lsu (shared memory, L1, MSHRs, AXI master) ---> L2

Units
-----

======================== ============= ========= ======================================================
Unit                     Module        Instances Job
======================== ============= ========= ======================================================
CTA dispatch, barriers   gsc_cta       1         accepts descriptors, places warps, allocates registers
                                                 and shared memory, 16 barriers, exit tracking, kill
                                                 and completion reports
Instruction fetch        gsc_ifetch    1         16 KB 4-way I-cache with parity, fetch arbitration,
                                                 line fills over AXI
Decode                   gsc_decode    1         decoder, two buffer entries per narrow warp,
                                                 per-warp scoreboard, gang issue arbitration
Gang manager             gsc_gang      1         gang table, joined state, ordered-path arbiter
Slice scheduler          gsc_sched     per slice greedy-then-oldest issue, watchdog, counters
Divergence unit          gsc_diverge   1         split and merge tables of every narrow warp,
                                                 branch split and re-join of gangs
Operand collectors       gsc_collector per slice eight collectors of three sources, bank arbiter,
                                                 ECC check, scrub requests
Register file            gsc_regfile   per slice four single-port banks, SECDED, write queues,
                                                 read-merge-write and scrub
Execution                gsc_exec      per slice INT and byte-SIMD pipe, FP32/FP16x2 FMA pipe, SFU
Load-store unit          gsc_lsu       1         coalescer, shared memory, shuffle, L1, 64 MSHRs,
                                                 AXI master
RAS and control          gsc_ras       1         APB3 registers, error records, interrupt, counters,
                                                 quiesce and local reset
======================== ============= ========= ======================================================

The shared types and the configuration struct live in gsc_pkg. Every RAM sits
behind gsc_ram_sp or gsc_ram_1r1w, whose simulation model lets the testbench
flip stored bits, and synthesis maps arrays over 4,096 bits to the ASAP7
fakeram macros.

Warps, threads and placement
----------------------------

A warp is named {slice, slot}. Narrow warp k of a CTA holds threads 8k to
8k + 7, and a partial last warp gets a partial live mask. Gang members take
the same slot index in slices 0 to 3 (gangs of four) or in the pair 0 and 1
or 2 and 3 (gangs of two). The leader is the member in the lowest slice.
Lone warps go to the least loaded slice. Placement only forms full gangs.
When fewer warps are left than the gang size, they are placed as the widest
full gang that fits, then as lone warps. For example, a CTA of three warps
in gangs of four becomes a gang of two (warps 0 and 1) and a lone warp 2,
and a CTA of seven warps a gang of four, a gang of two and a lone warp.
Every gang, shuffle group and halting group follows this placement.

Registers are allocated per slice in rows. A row holds four registers of one
warp, one in each bank, so a warp with R registers takes ceil(R/4) contiguous
rows of the slice's 256. Occupancy per slice is therefore
min(32, 256 / ceil(R/4)) warps (25 at 40 registers, 16 at 64). Shared memory
is allocated in contiguous 1 KB granules. Both searches run over flop bitmaps
with a shift-and run detector and a priority encoder, pipelined over several
cycles. Newly allocated register rows read as zero, and a CTA's shared
granules are written with zero before its first warp starts, so no stale ECC
state can raise an error.

Pipeline
--------

Fetch picks up to two warps per cycle whose instruction buffer is empty. A
joined gang is one fetch context, fetched once for all members through its
leader. The I-cache has 32 sets of four ways and 128-byte lines. Its data
array is split into two banks on the 16-byte fetch block, so two lookups in
different banks proceed together, each returning an aligned pair of
instructions. Up to four line fills are outstanding while hits for other
warps go on. Fetch stops for a split after a branch, barrier or exit until
the divergence unit has resolved it.

Decode writes up to two buffer entries per narrow warp, each tagged with its
split. It stops a pair at the first control instruction and at the split's
stop PC (the reconvergence PC of its innermost merge entry), and reports the
new PC to the divergence unit. The scoreboard holds a pending-write bit per
register per narrow warp. An instruction waits while a source or its
destination is pending (RAW and WAW) and while its destination is a source
that an earlier instruction of the same warp has not yet read from the banks
(WAR), because operands are read after issue and collectors finish out of
order. After a load, store or shuffle a warp issues nothing until the LSU
reports that the instruction passed address check, and in precise mode until
a global access completed without error.

With the load-split policy bit set, decode marks a ganged global load (LDG)
in which at least two members have lanes as a split-check load. The pair
ends after it, and its advance leaves the gang's context in the Ctrl state,
so nothing behind the load is fetched until the LSU has decided whether it
splits the gang. A member that runs load-split is fetched alone, and its
pairs carry the context's load-split bit. Decode writes such a pair only up
to the first instruction that goes to the ordered path (load, store,
shuffle, barrier, branch, exit) or that it finds invalid, and writes nothing
of a pair whose fill failed. It then sends an advance with the park bit and
the PC of that instruction. For example, a member that fetches ``add r4, r4,
1`` followed by ``shfl.xor r7, r6, 8`` writes the ADD and parks at the SHFL,
and a member whose pair starts with the SHFL writes nothing and parks there.
A halted member of a joined gang counts as free of hazards, like one whose
threads have exited, and its slice issues the gang's instructions with no
lanes. A halt of the leader keeps the gang's buffered pair and its fetch
eligibility, because the re-joined gang is still fetched through the
leader's entries.

Joined gangs are arbitrated first over disjoint slice sets, and each slice
scheduler fills a slice that no gang claimed, greedy-then-oldest over its
slots. A ganged instruction issues only when every member slice has a free
collector. A lone warp or a gang that has been ready but unissued for 64
cycles claims its slice or slices for the next issue, so neither can starve
the other and the watchdog stays quiet in fault-free runs. When several lone
warps of a slice claim at once, they take turns in round-robin order. We
started with oldest first, but then a warp placed into a freed slot lost
every claim to older warps that kept starving behind memory instructions and
waited past the watchdog limit. With round robin a claimant waits at most 64
cycles plus one issue for each claimant ahead of it.

A slice lets at most four of its eight collectors hold ordered-path
instructions (memory, shuffle, barrier, branch, exit). A lone warp whose head
goes to the ordered path is held in the instruction buffer while four
collectors, counting the issue stage, already hold such instructions. We do
this because the ordered path drains at the LSU's pace. In precise mode a
burst of global stores leaves at the AXI write rate (32 writes outstanding
against about 200 cycles, so 0.16 stores per cycle for the core), and without
the limit the stores take every collector of every slice and block all ALU
work. A held head is still eligible. It counts as ready for the starvation
claim and the watchdog, and a held head that has waited 64 cycles takes the
next free ordered slot through the claim. A ganged ordered head is held while
any member slice has its share full. Once it has waited 64 cycles it claims
the share in every member slice, and those slices then hold their lone
ordered heads until the gang has issued.

The scheduler reports two performance events per cycle. A collector stall is
a cycle in which the slice had an eligible instruction (held heads included)
but no free collector. An ordered-path hold is a cycle in which a collector
was free but the only eligible heads were held by the limit, so the slice
issued nothing. The two never count the same cycle.

Register r of the warp in slot w lives in bank (r + w) mod 4 at row
base(w) + r/4. Each bank is a single-port RAM of 256 rows of eight 39-bit
codewords and serves one access per cycle. The bank arbiter grants one
pending read (any collector, oldest first), the head of the bank's write
queue, or a scrub. Writes win when their queue is more than half full, and
scrubs go last with aging. A collector reads each distinct source register
once, so a three-source FMA costs three reads and one write of the four bank
accesses per cycle.

A collector with all operands dispatches to its pipe after reserving a slot
in the destination bank's write queue, because the pipes never stall.

Every pipe request and register writeback carries the CTA slot of its warp.
A bank drops a write (full or read-merge-write) whose CTA is dead at the cycle
it would reach the array. It still pops the queue entry and clears the
scoreboard bit, and a dropped read-merge-write still reads the row, so the
bank lock keeps its usual two cycles. A collector that holds an instruction
of a dead CTA sends nothing and is freed once no read of it is in flight,
which is at most six cycles after the dead bit rises. An assertion in the
register file checks that every row write comes from a slot of the CTA that
owns the row (taken from warp initialization). Scrubs are exempt because they
only rewrite codewords of the row they read.

Both the collectors and the register file report per warp slot whether
anything of the slot is still in the slice, registered, as busy_slots_o. For
the collectors that means an occupied collector or a dispatch register, and
for the register file a write queue entry, a writeback being pushed, or a
read-merge-write in progress. They are meant for the CTA unit, which frees a
CTA only once they have stayed low for two samples.

A double-bit error in a lane the instruction consumes poisons the collector.
The collector sends nothing on its pipe or the ordered path and writes
nothing, so the destination's scoreboard bit stays set, and it asks for the
kill of the CTA. It keeps the instruction, and its slot stays present, until
the CTA's dead bit rises. Freeing it earlier would let the warp present a
later ordered instruction to a gang whose other members still hold this one,
and would let the CTA be freed before the kill is recorded.

============ ===== ======= =========================================================
Pipe         Lanes Latency Operations
============ ===== ======= =========================================================
INT          8     3       integer, byte-SIMD, MOVI, S2R
FMA          8     4       FP32 and FP16x2 (two halves per lane)
SFU          2     6       RCP, RSQ, EX2, LG2; an 8-lane instruction takes 4 cycles
============ ===== ======= =========================================================

The INT pipe spends its first stage on the operand latch alone, because the
collector's dispatch register fans out into every unit of the lane. Single-cycle
operations finish in stage 2, and the multiply and SAD sums in stage 3.

The FMA pipe multiplies in stage 1, adds in stage 2, counts leading zeros in
stage 3, and normalizes, rounds and packs in stage 4. Its multiplier always
reads the raw operand mantissas. For FADD, HADD2, I2F and U2F the second
factor is a power of two, so the product is taken from the first operand
after the array and the operand select stays out of the multiplier's path.
Stage 2 registers both the sum or difference and the reversed difference,
and stage 3 picks one by the borrow, because the borrow of the 101-bit sum
comes too late to steer a select in stage 2. Compares, min, max and
float-to-integer conversions take stages 1 and 2 and are carried to the
output.

Each slice's pipes report which warp slots have work in them, in a registered
vector (busy_slots_o of gsc_exec). A slot's bit is set from the cycle after its
request reaches a pipe input until the cycle after its writeback leaves the
pipe, for every request, with or without a register write. An SFU instruction
stays in it for all four passes. For example, an INT request in cycle 10
writes back in cycle 13 and shows in the vector in cycles 11 to 14.

Memory, shuffle, barrier, branch and exit instructions leave the collectors on
the ordered path, in program order per warp and one group per cycle. A joined
gang's members leave in the same cycle, so the LSU and the divergence unit
always see a whole gang. The gang manager grants a group (slot, slice set)
only when every member collector has it ready and the LSU can take it, and
the members present their lanes in the next cycle.

A register write whose lane mask is not full is a read-merge-write: the bank
reads the row, replaces the written lanes with new codewords, keeps the raw
stored codewords of the other lanes, and writes the row back while holding
its write queue, so nothing else writes the row in between. A scrub is a
locked read-correct-write of the same kind. It re-reads the row, rewrites
only codewords that still show a single-bit error, keeps every other codeword
raw, and skips the write when none is left. A scrub queued on stale data can
therefore never overwrite a newer value or give an uncorrectable lane valid
check bits. The scoreboard bit clears when the row is written.

Divergence and gangs
--------------------

Each narrow warp has an 8-entry split table (PC, mask, state, link to its
innermost merge entry) and an 8-entry merge table (reconvergence PC, expected
mask, arrived mask, link to the outer entry). A warp starts with one split.
When a split's branch diverges, it becomes a taken and a not-taken split, and
a merge entry records the branch's reconvergence PC with the old mask as
expected. A split that reaches the reconvergence PC of its innermost entry
parks there, and when the arrived mask equals the expected mask the entry
becomes one split at that PC with the outer link. Exits clear the exited
threads from every split and every expected mask in parallel, and an entry
whose arrived mask then equals its expected mask fires. Masks stay disjoint
and cover the live threads, so eight threads bound both tables. Ready splits
of a warp take turns at every control instruction.

For example, a warp with all eight threads live executes ``bra.nz r1, L1,
J``, where lanes 0 to 2 have r1 nonzero. The split becomes split 0 at L1
with mask 0x07 and split 1 at the fall-through with mask 0xf8, and merge
entry 0 holds J, expected 0xff. Both splits run until they reach J and park.
When the second arrives, the entry fires and the warp continues at J as one
split with mask 0xff.

While a gang is joined, each member has exactly one split and all members
share its PC. A ganged branch whose outcome is not uniform over the gang's
active lanes splits the gang, each member continues alone with its own split
table, and the gang re-joins at the branch's reconvergence PC once every live
member has parked there and decode holds no instruction of any member. A
member parks as soon as decode has fetched past its last instruction, which
may still wait in decode for a source, and the gang's next instruction must
not issue ahead of it. A member whose threads
have all exited or halted leaves the gang. Its slice still takes part in the
gang's ordered groups, with no lanes, and a branch there leaves it alone. The
policy bits (merge enable, load-split enable, precise memory faults) are
sampled per CTA at dispatch.
With merge disabled, splits never merge and branch-split gangs never re-join.

A ganged load whose pieces hit in the L1 for some members and miss for
others splits the gang (load split), so the members that hit run ahead.
When a split-check load passes the ordered path, every member with live
threads arms for the LSU's decision. The decision can overtake decode's
advance, so each member latches it until its context waits in the Ctrl
state. Without a split the gang goes on joined. With a split each member
sets its load-split flag, leaves the joined presentation and is fetched
alone from the load's next PC. A member parks in front of its next ordered
instruction through a park advance. The gang re-joins when every live member
has parked, its decode buffer is empty and decode shows it idle (no pending
write, no memory wait, nothing in the issue stage or the collectors). All
flags clear in the same cycle, and the gang fetches the ordered instruction
ganged. The split region thus holds only INT, FMA and SFU work, and every
instruction that can fault or pass data between members executes ganged
with the gang's usual fault group, so a load split never changes a result.
The re-join also happens with merge disabled, because a shuffle must see
the whole gang whatever the cache timing. Since nothing behind a
split-check load is fetched before its decision, a joined gang never issues
a branch while an earlier load of the gang still waits for its L1 lookup.
The decision, the park and the re-join change only the context flops and
raise no table event. A decision for a member that is not armed, for
example one of a CTA killed meanwhile, is dropped. A parked member is never
reported blocked at a barrier and never counts as ready for the watchdog.

The gang manager keeps one table entry per warp slot and slice pair (a gang
of four uses pair 0). Each warp initialization names the slices of its
gang's members, and an entry stays forming, with fetch held for its members,
until every named member has been initialized. Gaps between the members'
initializations therefore do no harm. The entry has one parity bit and is
checked in every cycle. Its owning CTA is kept beside it, outside the
parity, so a flip in any entry bit (the valid bit included) gives one
TABLE_PARITY record and kills exactly the owner. The state flop of the entry
for pair p and slot t is ``u_gang.g_pair[p].g_slot[t].entry_q`` under
gsc_core, which testbenches may force.
Table storage
~~~~~~~~~~~~~

The tables live in RAM. Each slice has one 1R1W RAM (gsc_diverge_table) with
a row per warp slot, and the row holds the warp's whole split table, merge
table and the gang's re-join PC (782 bits). PCs are stored without their
three zero bits. The row is cut into 25 words of 32 bits, each with its own
SECDED code, so the RAM is 975 bits wide. Synthesis builds it from 22
fakeregfile_32x46 macros side by side per slice. Only the running context of
each warp is in flops (gsc_diverge_warp), because fetch looks at every warp
in every cycle. It holds the split being fetched (index, PC, mask, stop PC and
whether it waits for a resolution), the live mask, the barrier epoch of a
waiting split and a dead bit.

An advance only moves the context PC. Everything that changes a table is an
event: a branch, barrier or exit resolution, a park (an advance that reaches
the stop PC), a warp initialization, and a gang re-join. Events go through a
five-stage pipeline at one per cycle and slice:

======= ===============================================================
Stage   Work
======= ===============================================================
select  picks the event, reads the row and takes the running context
correct SECDED check and correction of the 25 words, and the branch
        outcome against the running context (uniform, park, a side at
        the merge PC)
modify  applies the event to the row (free-entry search, arrival at the
        merge entry, exit clearing every mask, barrier waits released)
write   picks the next split round-robin after the stopped one, reads
        its stop PC and writes the row back
load    loads the running context of the warp from flops
======= ===============================================================

Resolutions from the ordered path go first. Parks, initializations and
re-joins wait as a pending bit per slot and take the free cycles, in
round-robin order picked a cycle ahead. A request
that has waited seven cycles goes ahead, and the resolution of that cycle
waits in a one-entry skid register. The context stays invalid from the event
until the load stage loads it, so the next event of a warp always reads the
row after it was written. Events of one slot that follow each other closer
than that still work, because a read in the cycle of the write returns the
old row: the correct stage then takes the row from the write stage or from
the row written a cycle earlier, and the modify stage takes it from the
write stage. The choice is made a cycle ahead, so the modify stage starts
from flops.

The load stage is there for timing. It drives the context flops of all 32
warps of the slice, so it starts from registers and gets its slot as a
one-hot vector decoded in the write stage. A kill or halt in the load cycle
still stops the load. Table ECC records leave the table at the same stage.
The select stage reads the contexts of both candidates (the picked request
and the resolution) and chooses between them last, because the choice
depends on the resolution that arrives in the same cycle.

A branch whose reconvergence PC equals the running split's stop PC creates
no merge entry. Both sides link to the current entry, which fires when all
of them arrive. A side that lands on the merge PC joins the entry at once.
A split that waits at the barrier stores its CTA's epoch bit, which every
release flips. It counts as ready whenever the stored bit differs, in the
running context (compared in flops every cycle) and in the row (at the
modify stage). When no split is ready, the write stage picks a waiting split,
so a warp whose live splits all wait at the barrier still shows it. A
released split whose PC is its stop PC is fetched, and decode turns it into a
park without issuing anything.

For example, warp 5 runs ``bra.nz r1, L1, J`` with split 0 (mask 0xff) and
lanes 0 to 2 taken. The resolution reaches the select stage in the cycle after
the ordered path, the write stage three cycles later writes split 0 at L1
(0x07), split 1 at the fall-through (0xf8) and merge entry 0 (J, expected
0xff) and picks split 1, because the pick starts after the stopped split.
The load stage puts split 1 into the context in the next cycle, and fetch
can use it in the cycle after that.

Every event corrects and rewrites its row, so it also scrubs it. A corrected
word gives a TABLE_CORRECTED record without the interrupt. An uncorrectable
word loads no context, writes nothing and kills the CTA with a TABLE_PARITY
record. Initialization writes the row without reading it. A kill or halt sets
the warp's dead bit and drops its pending and in-flight events, so none of
them writes the row or loads a context, and the bit clears with the next
initialization. The unit reports per warp whether an event is pending or in
the pipeline (event_busy_o), for the CTA unit's drain.

Barriers
--------

Each of the 16 CTA slots owns one barrier. A warp arrives when its barrier
instruction passes the LSU input, which is after the warp's earlier shared
accesses (replays included) are done and its earlier global stores have
invalidated their lines and are queued. The barrier counts arriving threads
against the CTA's live threads. Exits and halts lower the live count, so a
barrier can complete on an exit, and a warp that halts while some of its
threads wait at the barrier also takes them out of the arrivals. Completion
releases every waiting split of the CTA. If every live thread waits at the
barrier or is parked at a merge point and the barrier is not complete, the
CTA is killed with a BARRIER record.

The arrival carries the PC of the barrier instruction, and gsc_cta keeps one
candidate per CTA for that record: the waiting warp with the lowest index
within the CTA, its lowest waiting lane and that lane's barrier PC. An
arrival replaces the candidate when it comes from a lower warp, or from the
same warp with a lower lane, so a warp whose two splits wait at two barrier
instructions reports the PC of its lowest lane. A release and a new
placement clear the candidate, and so does a halt of the candidate's warp,
because its threads leave the arrivals. Exits, halts and arrivals of a
killed CTA are ignored, so late events cannot wrap its counts.

Load-store unit
---------------

Groups arrive from the ordered path into a two-entry skid buffer, or go
straight to address generation when the buffer is empty. The gang manager
samples ready_o and its group arrives up to two cycles later, so the LSU
raises ready_o only when the buffer has room for every group that the last
two ready cycles may still bring, plus one. The input therefore takes at most
two groups in three cycles.

Address check comes first: a misaligned address or a shared address outside
the CTA's allocation faults the group before any lane takes effect. Global
accesses are coalesced into 128-byte line pieces, one piece per cycle into
the L1. Shared accesses go to 32 banks of 512 SECDED words, one word per bank
per cycle, with a broadcast for equal addresses, and conflicting lanes replay
in later cycles. The read check picks the failing bank in the cycle after
the read, and the lane, record and scrub request follow a cycle later, while
the instruction is still held. Shuffle uses the shared-memory crossbar
without an array access. Global load data is collected in the load return and written to the
destination register only after the pieces that hold it have returned
without error, so a faulting load leaves its registers untouched. An
ordinary load writes its whole group in one writeback. A split-check load
(below) is written back member by member.

Every global load or store holds one of 32 instruction slots until its last
piece has returned. Returned load words wait in one 32-row 1R1W RAM per lane
(row = slot), each word with its own SECDED code. A piece writes only the
lanes it serves, and every write is a whole row of one lane RAM. When the
slot completes, all lanes are read in one cycle and decoded on their way to
the writeback register. A single-bit error in a lane of the mask is corrected
and recorded. A double-bit error drops the whole result, so the destination
stays pending, and the LSU records it with the interrupt and raises a kill
request for the CTA, as an uncorrectable shared-memory word does. Both use the
shared-memory error classes, and the record's address then holds the slot.
The slot is released without waiting for the check. The writeback register
throws a dropped result away. The check results of all lanes are registered
before the record picks its lane, so the record and the kill request leave
two cycles after the writeback. The memory pass of a load in precise mode
leaves a cycle after its writeback, so that it can be withheld from a
dropped result.

The L1 holds 32 KB in 64 sets of four ways of 128-byte lines. It is
write-through with no write allocate, and tags and data carry parity. The
tags of a set's four ways share one RAM row, so an allocation writes the whole
row back, with the row written in the cycle before forwarded to it. Misses
allocate one of 64 MSHRs, each owning one AXI read ID, and a later miss to the
line merges into an open MSHR. A completed fill drains one target per cycle
to the load return. A hit takes the delivery port first, and the drain also
yields to a load whose tag matches but whose data fails parity, so the
install enable does not wait for the parity check.

Requests are ordered by their age at LSU entry.

* A store invalidates its lines when it enters the LSU and marks an in-flight
  fill of such a line, which is then not installed and takes no new merges.
  It also marks every older read of its line that is still held, and a marked
  read's fill is never installed.
* A read of a line waits until every older write to that line has its
  response, whether that write is still held or already sent.
* A write waits until every older read of that line, held or sent, has
  returned its data.
* A younger request never holds an older one.
* Writes use one AXI ID, so they complete in order.

The write table holds up to 64 store pieces in entry order and sends the head
once every older read of its line has returned. Each entry keeps a registered
flag that its read set is empty, so picking the head is one bit of a 64-entry
mux rather than a reduction of the head's whole read set. Sending is a
two-stage pipeline. The head's line data and strobes are read from the table
RAM while the entry before it sits on the request port, and the AXI master
takes the next write in the cycle that the last beat of the current one
leaves. Stores that each touch a line of their own therefore keep the W
channel busy in every cycle.

Together these rules make every load return exactly the newest older write of
its line, and keep every valid line equal to the L2's copy. Two Murphi models
check them (make model, outside CI). The message model (dv/murphi/l1_order.m)
has one line, six requests, two MSHRs, an L2 that serves reads in any order
and fails reads and writes at will. It explores 358,503 states in about a
second and finds no error. Without the marking of held older reads it finds
the stale line of a held load that installs its fill after a younger store
had nothing to invalidate. The pipeline model (dv/murphi/l1_pipe.m) runs the
lookup (S1 reads tags, data and the MSHR state, S2 acts) and the fill (F1
reads the mark, F2 installs) cycle by cycle with seven requests and three
MSHRs, 4.4 million states in about 25 seconds. It settled two choices that the
plan leaves open:

* the install in F2 checks the MSHR mark as it stands in that cycle, because
  a store that enters while its fill is in F2 must still stop the install
  (without it the model installs a stale line);
* an MSHR allocated in S2 is forwarded to the requests behind it whose view
  was read earlier, so a second miss to the line merges instead of opening a
  second read (without it the model opens two reads of one line).

The models leave out the data of other lines, partial-line stores, L1
parity replay and quiesce, and they treat the ordering queue as ideal. Each
counterexample is a directed test of the LSU testbench. For the first, a load
misses, its fill is held in the L2 model, and the data is released so that
the fill's first drain cycle meets the decision of a store to the line. Each
round moves the release by the gap seen in the round before and then one
cycle either side, and the test requires that some round puts the store's
decision into the install cycle. A load after the store must return the
stored word, which a stale installed line would not. For the second, four
loads of one missing line are streamed so that two
decide in consecutive cycles, and the L2 model must see exactly one read of
the line.

We measured the LSU in its unit testbench with a fast L2 (10 to 20 cycles)
and no backpressure. The stream models the gang manager's grant latency, and
every figure is for 192 instructions of eight lanes from 16 warps, except the
store bandwidth, which is four 32-lane stores with every lane in a line of its
own (128 writes of one word).

============================== ================ ================
Measure                        Four-entry input Two-entry input,
                               buffer, old      pipelined writes
                               write table
============================== ================ ================
Shuffles, groups per cycle     0.995            0.664
L1-hit loads, groups per cycle 0.555            0.533
Stores, groups per cycle       0.236            0.290
W beats per cycle              0.801            1.000
============================== ================ ================

Shuffles show the input cap of two groups in three cycles. Loads are bound
by the load return, which takes two cycles per instruction, and stores by
the four W beats of each line write, so the smaller buffer costs them little.
Split-check L1-hit loads of the eight gangs of two, with both members in one
piece, reach 0.587 groups per cycle, because every member hits and the load
finishes once.

When a CTA is killed, the LSU drops its work as soon as the kill has taken
effect (the cycle after kill_i). Its groups are dropped at dispatch, shared
accesses stop between conflict passes, load pieces still ahead of the L1
return at once without opening an MSHR, held stores are dropped at the head
of the write table or on its request port, and results are dropped at the
writeback register. A store whose AWVALID is already up completes its
beats, because AXI allows no withdrawal, and fills already in MSHRs complete
on AXI and are answered. cta_busy_o stays high for the CTA until none of its
requests, slots, held writes, AXI transactions, writebacks or load-split
decisions remain.

Split-check loads
~~~~~~~~~~~~~~~~~

Decode marks a global load of a joined gang as split-check when the CTA has
loadsplit_en set and at least two members have lanes in it. For every such
load that passes address check, the LSU tells the divergence unit whether
the load splits the gang (lsplit_o: slot, group, CTA and split). The L1
reports the first lookup of each load piece, in piece order, as a hit or a
miss. A piece that stalls for want of an MSHR or of a target counts as a
miss, and its later lookups are not reported, so the decision never waits
for a fill. The load return keeps a running set of the members that missed,
and sends the decision two cycles after the lookup of the load's last
piece. A member with lanes hit if every piece holding one of its lanes hit,
and the load splits when at least one such member hit and at least one
missed. A load with no lane at all is decided when its slot is allocated,
and does not split. There is no decision for a load that faults at address
check, or for one whose CTA has been killed by the time of its last lookup.

A split-check load finishes member by member, whether it split or not. Each
slot keeps, per member, the number of pieces that were looked up but have
not returned, and a flag that one of them failed. Once the decision has
left, every member whose count is zero and whose flag is clear is written
back (its own slice and lanes) and, in precise mode, passed. Members that
become ready together finish together, so a load whose members all hit
takes one finish like any other load. When the whole load is in, only
members with a failed piece are left. In precise mode they halt alone, and
the record names the narrow warp of the lowest failed lane. With precise
mode off, the whole issuing group halts, as for any load. A double-bit error
in a return row drops only its own member's result and withholds that
member's pass.

For example, take a gang of four whose members 0 and 2 read warm lines and
whose members 1 and 3 read cold ones. The four pieces are looked up in four
cycles, and the decision (split) leaves two cycles after the last lookup.
Members 0 and 2 are written back together a few cycles later and run ahead,
while members 1 and 3 are each written back when their own fill returns. If
one piece held lanes of members 0 and 1, its miss would make both members
miss, and both would finish on that fill.

Errors and recovery
-------------------

======================================== ============================================= ==================
Event                                    Action                                        Report
======================================== ============================================= ==================
single-bit error in registers or shared  corrected for the consumer, scrub queued      counter, record
memory
I-cache or L1 parity error               line invalidated, refetched, replayed with    counter, record
                                         no architectural effect
double-bit error in a consumed lane      the instruction writes and sends nothing, the record, interrupt
                                         CTA is killed
double-bit error in a lane not consumed  data left as is                               record
gang table parity, double-bit error in   CTA killed                                    record, interrupt
a split and merge table row
single-bit error in a split and merge    corrected and written back by the warp's      counter, record
table row                                next event
AXI SLVERR or DECERR                     the issuing warps halt at the instruction,    record, interrupt
                                         the CTA runs on and reports FAULT
misaligned or out-of-range address,      as an AXI error                               record, interrupt
invalid opcode
ready warp unissued for the watchdog     none                                          record, interrupt
limit
barrier that cannot complete             CTA killed                                    record, interrupt
======================================== ============================================= ==================

A kill stops issue for the CTA within a few cycles, and the record and
interrupt follow within 200 cycles of the read that found the error.
In-flight writebacks to the CTA are dropped, and so are its stores that have
not reached AXI. A CTA's slots, registers, shared memory and barrier are
freed, and its report sent, only when nothing of it remains in flight, so
late data can never land in a newly placed CTA.

gsc_cta tells "nothing remains" by presence rather than by waiting a fixed
time. Each slice reports per warp slot whether anything of it is in a
collector, a pipe or a write queue, the divergence unit reports per warp
whether a table event is queued, and the LSU reports per CTA whether any
request or AXI transaction remains. A CTA (finished, faulted, killed or
aborted alike) is freed once every thread has exited, halted or been killed
and all three reports have been low for the CTA in two consecutive samples.
The two samples cover a hand-off in which an item sits in no unit's report
for one cycle. The decode scoreboard is not part of this, because a
destination poisoned by a double-bit error stays pending for good.

A kill sets a dead bit for the CTA slot, which stays set until the slot is
placed again. Decode drops the buffered instructions of the CTA's warps and
refuses their issue from the kill cycle on, and also refuses a warp that is
initialized into a dead slot in the kill cycle. The gang manager never
grants an ordered-path group of a dead CTA, and the register file drops its
writes. gsc_cta takes a kill request in every phase until the CTA is freed
and holds back the report and the release while one is pending, so a kill
that arrives after the CTA drained still ends in a KILLED report. When a
CTA is freed, decode clears whatever its warps still show as pending.

When a warp halts on a fault, decode clears its memory wait and the pending
bit that the faulting load set, so STATUS.quiesced and the idle bit can rise
while the CTA runs on. With precise mode off, an AXI error on a load that is
not the warp's last memory instruction leaves that load's bit set until the
CTA is freed.

Records that raise no interrupt (corrected errors, unconsumed double-bit
errors) enter the 16-entry record FIFO only while more than four entries are
free, and otherwise only their counters move, so the record of a kill or a
fault always finds room.
