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
the divergence unit has resolved it. Every fetched pair needs an advance
from decode before its warp fetches again, and decode sends one advance per
cycle. Lone warps therefore get at most two instructions per cycle for the
whole core, so one issue per slice and cycle needs gangs, whose pair serves
every member.

The I-cache tags are flops with one parity bit over the tag and the fill's
response. A fill picks its victim way at allocation and clears that way's
valid bit. The victim choice skips every way that a valid fill slot holds,
cancelled or not, so a way has at most one fill in flight and its entry stays
invalid until that fill leaves. The last beat of a line reaches fetch in
cycle T, straight from the LSU's registers. In T we register a one-hot write
enable for the entry together with the finished entry (tag, response and
parity), and at the end of T+1 the entry and its valid bit are written, at
the same edge as the last data bank write. We build the entry a cycle ahead
because the set and way decode and the parity, placed in front of all 128
entries, missed the clock. A lookup of the set sees the old tags up to T+1
and the new line from T+2. A miss looked up in T+1 still finds the fill slot
at T+2, so it does not fill the line again, and the wake of that cycle lets
it look up again at once.

When other requests meet a tag write on the same set, they go in this order:

* A parity or fault drop of the set in T+1 is applied first, and the write
  after it.
* An invalidate in T or T+1 wins, and the entry stays invalid. One in T
  cancels the fill before its write enable is registered, and one in T+1
  clears every valid bit at the edge of the write.
* A fill cancelled by an invalidate writes neither its tag nor its valid bit.

Under quiesce fetch selects no warp and allocates no fill slot, so a miss
looked up as quiesce rises leaves its warp to look up again once quiesce
ends. A slot allocated before then still sends its request, which the AXI
master takes under quiesce as at any other time, and fetch shows the slot as
busy until its fill leaves. STATUS.quiesced therefore waits for every fill
that fetch has started.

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

gsc_decode holds the buffer entries and the per-warp state, works out the
hazards of every head and applies the pops, halts and kills. The issue
updates are formed per warp. The instruction that each warp would issue
(its own head, or the leader's head while a gang of its slice is loaded) is
selected before the picks arrive, and a pick only compares its slot with the
warp's, so the scoreboard, the memory and ordered-path waits and the pops
all follow the pick through one compare. The busy flag of each warp
(warp_busy_o, read by the divergence unit for a re-join and by the core's
idle bit) is registered from the present scoreboard, memory wait, issue
stage and collectors, so no pick reaches it. A warp picked in the last
cycle is missing from that flop for one cycle, and decode ORs in the
schedulers' issue stages after the flop to cover it. The rest of the unit
sits in these submodules:

================ ==========================================================
Module           Job
================ ==========================================================
gsc_decode_pair  decodes one fetched pair (one instance per fetch lane) and
                 cuts it at the rules above
gsc_decode_sb    pending-write bits of every narrow warp, and the
                 destination of its memory instruction for an LSU fault
gsc_decode_issue registered readiness of the heads, the gang hold and claim,
                 and the gang arbiter (gsc_decode_gang)
gsc_decode_fault fault reports of heads whose fill failed or whose word is
                 invalid, one per cycle, naming the lowest lane of the head's
                 registered fetch mask outside halted members
gsc_decode_adv   advance events to the divergence unit, one per cycle
================ ==========================================================

Joined gangs are arbitrated first over disjoint slice sets, and each slice
scheduler fills a slice that no gang claimed, greedy-then-oldest over its
slots. A gang of four or up to two pairs load in a cycle. When both kinds
have a candidate, an urgent (starved) gang goes first (a gang of four if
both kinds have one), and otherwise the kinds alternate: the kind that did
not load goes first the next time both have one, and pairs go first after
reset. Within each kind the ready gangs take turns in round-robin order. A
ganged instruction issues only when every member slice has a free collector.
A lone warp or a gang that has been ready but unissued for 64 cycles claims
its slice or slices for the next issue, so neither can starve the other and
the watchdog stays quiet in fault-free runs. When several lone warps of a
slice claim at once, they take turns in round-robin order. We started with
oldest first, but then a warp placed into a freed slot lost every claim to
older warps that kept starving behind memory instructions and waited past
the watchdog limit. With round robin a claimant waits at most 64 cycles plus
one issue for each claimant ahead of it.

Decode and the schedulers are separate units in the layout, and a signal
that leaves decode for a scheduler and comes back crosses two unit
boundaries. We keep the gang pick and the lone pick to one such round trip
between them, and start that round trip at flops with few loads. The lone
claim of a slice (starve_o) comes from flops of the scheduler alone. It
shows the warps that are starving now and were ready for a lone pick in the
last cycle, less those whose head takes the LSU path while the share gate is
set. The starvation flags go to decode as they are (gang_starve_o), and
decode ANDs them with its own gang readiness wherever it reads them, in the
claims of gangs as well. The scheduler offers its lone pick (pick_valid_o,
pick_slot_o) without looking at the gang load, and decode drops the pick of
a slice that takes a gang in the same cycle, just as the scheduler's issue
stage takes the gang. The gang pick therefore reaches decode's PC,
scoreboard and wait flags without leaving decode.

Decode holds a warp back for a cycle after each pick and each new head, so
a head that is ready is the one decode showed in the last cycle. The
scheduler therefore reads the LSU-path flags of the heads for the share
gate, the lone claim and the pick from its copy of the last cycle's flags
(ordered_q), and decode's readiness masks read a copy of the head valid
flags (head_valid_q). Both copies equal the present values wherever they
are read, and the buffer valid flags, which fan out into every head, no
longer start the lone pick. Before, the path from the buffer valid flags
through the slice 0 scheduler's starve_o, the gang pick and the slice 1
scheduler's lone pick back into decode crossed four boundaries and missed
400 MHz by 1,912 ps in make pnr-assembly. Two round trips remain. One is
the lone pick itself, from decode's readiness through a scheduler's pick
into decode's issue updates. The other is the gang load, which enters a
scheduler's share count and lone claim and comes back to decode's limit
flops through ord_full_next_o.

Decode also decides for each slice whether its issue stage takes an
instruction in this cycle, and sends the decision to the scheduler
(take_i). A slice takes while quiesce is clear and its stage is empty or
every member slice of the staged instruction has a free collector (go_i).
Decode reads every scheduler's stage (stage_o) and the collectors' free
flags for go_i anyway, so the gang pick needs no answer from the
schedulers. An instruction whose CTA is killed in the stage leaves it
without issuing, as before. With go_i set the slice takes in the kill
cycle, as before, and otherwise only in the next cycle. We accept that
cycle because the kill match reads decode's live flags through the
scheduler, and with the match inside the take the path from decode's live
flags through both schedulers' match, the gang pick and back into the
schedulers' watchdog counts missed 400 MHz by 528 ps in make pnr-assembly.
With the changes of this and the next two paragraphs that chain is gone,
and make pnr-assembly meets 400 MHz at both corners.

The gang arbiter forms its requests from the ready gangs and the lone
claims alone, and reads the take only in the choice of the kind. A gang of
four counts as a candidate, urgent or not, only while all four slices take,
and a pair only while both its slices take. The alternation flag
(prefer_four_q) moves only in a cycle in which both kinds have a candidate
after the take, and each pair's pointer moves only when its own grant
loads, so every cycle's grants and loads are those of an arbiter that masks
its requests with the take. The gang's instruction for each slice is
selected from the candidate gang of four and the candidate pair before the
take is known, and the take chooses between them.

Each scheduler clears a slot's starvation and watchdog counts in the cycle
its instruction enters the stage. To keep the load off the counters' carry
chains, the count flops step from the counts as read without looking at
the load, and a flag registered from the load (loaded_q) clears the slot's
counts as they are read in the next cycle. The counts as read are those of
the table under Watchdog in every cycle. The threshold flags (starving,
at_limit_q) still take the load at their last gate.

Issue timing is unchanged except in two cases, the kill above and the one
below, and the scoreboard and the reference model are unchanged. A warp
starts to claim in the cycle in which its flag rises, as before, because a
starving warp was waiting, and so ready, in the cycle before. A warp that
loses its readiness without issuing, because its CTA is killed, it is
halted or a fault drops its head, still claims its slice for one cycle. The
gang arbiter then keeps the gangs with a member in that slice out for that
cycle, although no starving warp can issue there, and the slice issues
another lone warp or nothing. Each such event costs at most one gang
instruction, and for a gang of four that can be the cycle of all four
member slices unless a pair or a lone warp takes it. The warp's flag then
needs 64 more cycles of waiting before it can claim again. gsc_sched
asserts that the claim covers every starving ready warp, that a claim with
no starving ready warp comes from a warp that lost its readiness, and that
a ready head equals its copy. gsc_decode asserts that every issue update of
a slice meets a load of that slice's issue stage for the same slot.

A slice lets at most four of its eight collectors hold instructions that go
through the LSU input (loads, stores, shuffles, barriers and exits, which we
call the LSU path). A lone warp whose head takes the LSU path is held in the
instruction buffer while four collectors, counting the issue stage, already
hold such instructions. We do this because the LSU path drains at the LSU's
pace. In precise mode a burst of global stores leaves at the AXI write rate
(32 writes outstanding against about 200 cycles, so 0.16 stores per cycle for
the core), and without the limit the stores take every collector of every
slice and block all ALU work. Branches are outside the share. They neither
count toward it nor wait for it, so a warp looping over ALU work keeps
issuing its branches while other warps' stores fill the LSU. A held head is
still eligible and counts for the starvation claim, and a held head that has
waited 64 cycles takes the next free place in the share through the claim. A
ganged head on the LSU path is held while any member slice has its share
full. Once it has waited 64 cycles it claims the share in every member
slice, and those slices then hold their lone LSU-path heads for as long as
the limit of a member slice holds the gang.

Lone warps and gangs take turns at the share, so neither can keep the other
out. A lone LSU-path head that has waited 64 cycles raises a lone claim in
its slice (lone_claim_q) when it is held, or when a gang's LSU-path
instruction enters the slice while it waits. While the lone claim stands,
the slice shows its share as full to decode (ord_full_next_o), so no gang's
LSU-path head with a member in the slice is handed in, and the share gate
ignores gang claims. The lone claim ends when a lone LSU-path instruction
enters the slice's issue stage, or when no starved lone LSU-path head is
left in the slice (it issued, or its warp was killed or halted). Whenever a
lone LSU-path instruction enters while a gang claims the slice, the gangs
have the next turn (gang_turn_q), and no lone claim is raised until a gang's
LSU-path instruction has entered the stage or no gang claims the slice any
more.

The bound counts gang instructions, one for one. Once a lone LSU-path head
has waited 64 cycles, at most one gang LSU-path instruction enters its slice
before the next lone one, and several starved lone heads are picked in the
round-robin order of starving warps. A claiming gang waits for at most k + 1
lone LSU-path instructions in each member slice, where k is the number of
gang LSU-path instructions that enter the slice ahead of it (a claiming gang
that the urgent round robin puts ahead of it, or a pair by its turn below).
The one more is a starved lone head that raised the lone claim before the
gang began to claim, and it goes first. The turn of a claiming gang can
lapse in a cycle in which one of its member slices cannot take it. The
shares then have room, so the gang is no longer held and its claim ends.
During a lapse lone LSU-path instructions enter freely until the shares are
full, and the count starts again. For example, with gangs of four that
stream scattered stores and a starved lone store in slice 1, slice 1 takes
the lone store as soon as its share has room, then one gang store, then the
next starved lone store. The lone claim lasts until the starved head is
picked, which takes a few cycles once the head is no longer held by the
share.

A gang claims only while its head is held by the limit of a member slice,
which is a full share or a lone claim. A gang that is held only by another
gang (see below) does not claim. The other gang goes in once the shares
have room, and holding the lone heads of the member slices would not bring
that closer. For example, a gang of four held only by the pairs' turn
would otherwise claim all four slices while the pair waits for a collector,
and slices 2 and 3 would each let one lone store in and then hold all their
lone LSU-path heads until the gang of four went in.

A slice is stalled when its issue stage has held an instruction for 64
cycles that waits for a free collector of the slice. A stalled slice cannot
pass on the lone instruction that would end its lone claim, and its share
may never drain while the stall lasts. A gang with a stalled member slice
therefore does not claim, and a gang of four does not hold the pairs while
a slice is stalled. The gang's own hold is unchanged, so a lone claim in the
stalled slice still keeps every gang out of that slice. For example, when
slice 3 has no free collector for 400 cycles, a gang of four with a store
starves behind it, but the pair of slices 0 and 1 and the lone warps there
go on issuing stores, and once slice 3 has collectors again its starved
lone store enters before the gang's store. gsc_sched counts the cycles of
the wait as it counts starvation, because a slice without a free collector
for one cycle is common and a check on the current cycle alone would make
the claims start and stop on every short wait. The bounds of this section
hold from the cycle in which no member slice is stalled, and after a stall
ends they add one more drain of the member shares.

Gangs of four and pairs take turns too. A gang of four needs room in all
four shares in the same cycle, and a pair only in its own two. Without a
rule, pairs that stream stores in both halves refill each half's share in
the cycle it opens, and a gang of four waits until both streams end. We say
that a gang has starved when its head takes the LSU path, is ready and has
waited 64 cycles. Decode sees that one cycle late for these turns, because
it registers the starvation of each gang before it combines them (see the
hold flops below), so for the turns a gang counts as starved from the cycle
after its scheduler's flag rises. Claims and the urgent round robin use the
flag at once. While a gang of four has starved and no slice is stalled,
decode holds the LSU-path heads of every pair, just as the gang's claim
holds the lone heads of its slices. The shares then drain until all four
have room, and the gang goes in.

The pairs of each half get their turn back through a flop in
gsc_decode_issue (pair_turn_q, one per half). It is set when an LSU-path
instruction of a gang of four is handed to the slices while a pair of the
half has starved. It is cleared when an LSU-path instruction of a pair of
the half is handed in, or when no pair of the half has starved any more.
While the pairs of a half have the turn, decode holds the LSU-path heads of
every gang of four instead, and a starved gang of four does not hold the
pairs of that half. Gangs of four do not hold one another. They need the
same four shares, and the urgent round robin of the gang arbiter already
serves the starved ones in turn. The pairs of the two halves share no
slice and never hold each other. The reduced build forms no gangs of four,
so the rule does nothing in it.

A starved gang of four waits for at most one LSU-path instruction of every
other starved gang of four, in round-robin order. It waits for at most one
pair LSU-path instruction in each half for every gang of four instruction
that goes ahead of it, and one more. That one is a pair that held the turn,
or a pair handed in during the cycle in which the gang starved, before the
hold takes effect. A starved pair waits for at most one LSU-path
instruction of a gang of four for every starved pair of its half that the
round robin puts ahead of it, and one more. The lone turns come on top of
these counts, as described above. For example, with pairs that stream
scattered stores in slices 0 and 1 and in slices 2 and 3 beside a gang of
four whose store has starved, at most one more pair store enters each half,
all four shares drain until they have room, and the gang's store enters.
Each half then takes one pair store before the next store of a gang of four.

These counts start in the cycle in which decode sees the waiting gang
starved. Counted from the scheduler's flag, the pair instructions ahead of
a gang of four and the gang of four instructions ahead of a pair can each
be one more. A half can take two pair LSU-path instructions before the hold of a starved
gang of four takes effect, one in the cycle of the gang's flag and one in
the next. A starved pair can also wait for a gang of four instruction handed
in during the first cycle of its own flag, which does not give its half the
turn. For example, when a pair starves in the cycle in which a starved gang
of four is handed a store, a second starved gang of four can be handed a
store in the next cycle, and only that one gives the pair's half the turn.

These holds only keep instructions back, so the share gate and its count
are unchanged and the share is never exceeded. In the performance events
and the watchdog, a gang head counts as held by a full share while it is
held by the limit of a member slice that is not stalled (a full share or a
lone claim). A gang head held by another gang counts in the same way only
while the holding gang is itself held by the limit of a slice that is not
stalled. A head held only by the pairs' turn, or only by the limit of a
stalled slice, counts as held by a claim, so its watchdog count runs on
under a backlog. The gang that holds it goes in within the bounds above
once the shares have room.

The hold is decided from flops. Each scheduler keeps a share gate (gate_q)
that is set for the next cycle when the next count reaches four
(ord_throttle_d) or when decode claims the slice in this cycle
(ord_claim_i). The next count adds the collectors that hold LSU-path
instructions in this cycle (ord_held_o of the collector, a count of
registered flags), the issue stage unless it is killed, and the instruction
that enters the stage. A collector that is freed in this cycle is still
counted, so a held head sees the free place one cycle after the release. We
accept that cycle because the release depends on the collectors' dispatch,
and the path from there through the count into the gate missed 400 MHz by
269 ps in the full build. The count can only be too high, so the share is
never exceeded, and gsc_sched asserts that the collectors' count plus an
LSU-path instruction in the issue stage never passes four. The pick sees the
gate through one AND per slot, beside the decoder's registered readiness,
and decode's gang hold reads a flop set from the next cycle's limit.
Before, the claim was formed in decode from the registered limit and fed
back into the same cycle's pick, and the path from ord_throttle through the
claim and the pick into decode's warp_busy_o, pc_q and sb_q missed 400 MHz
by 657 ps (make synth). A claim now takes effect one cycle after its gang
starved and ends one cycle after the gang issued. Issue latency is
unchanged, so the scoreboard and the reference model need no change. The
gain has not been measured yet. The path that remains starts at gate_q and
has the depth of the pick itself.

Decode registers the gang hold (four_held, pair_held) from the gang's head
in this cycle and the limit that each member slice will show in the next
cycle (ord_full_next_o of gsc_sched, which is ord_throttle_d or the next
cycle's lone claim). The leaders' LSU-path flags and the limits of the
member slices (any of four, either pair) go into flops of their own, and the
hold is their AND after the flops, so the late limit loads three flops
rather than one per gang. The head can change in between only for a gang
that is not ready in the next cycle anyway, because it was picked, its
entries were dropped or its CTA is being killed. Whenever the gang pick
reads the hold, it therefore holds the hold of that cycle, and issue timing,
the scoreboard and the reference model are unchanged. Before, the
gang pick read the registered limit of every member slice and decoded the
leader's head in the same cycle, and the path from ord_throttle through the
hold and the gang pick into decode's warp_busy_o and pc_q missed 400 MHz by
384 ps (make synth). gsc_sched asserts that no LSU-path instruction enters
the issue stage while its slice's share is full.

The holds between gangs join the limit flops after them, so the gang pick
reads a few flops per gang through one more gate. One more flop
(four_hold_q) is set when decode sees a gang of four starved in this cycle
and no slice will be stalled in the next. A gang of four is held by its
head's LSU-path flag with the limit flop of the gang of four or the turn of
either half (pair_turn_q). A pair is held by its head's flag with the limit
flop of its half, or with four_hold_q while its half has no turn. The stall
flags are flops of the schedulers (stalled_o), and decode registers them
once more (stalled_q), so they reach the hold in step with the limits.

Decode registers, for every leader slot, whether its gang has starved
(four_starving_q for the gangs of four, pair_starving_q for the pairs of
each half). A gang has starved there when it is ready in the masked
readiness that the gang pick uses, its head takes the LSU path and the
scheduler shows its starvation flag (gang_starve_o). The OR over the
starved gangs of four and the OR over the starved pairs of each half read
these flops, masked with the kills of this cycle and the picks of the last
cycle, which are flops as well. The buffer heads and the round trip through
the schedulers' flags therefore stay off the hold flops. Before, the ORs
read the same terms unregistered, and the path from the buffer heads
(ent_valid_q) through the starvation OR of the gangs of four into the pair
hold flops (pair_full_q) was the latest path of the layout estimate in make
synth. A head dropped by an LSU halt is not masked, so its gang stays in
the OR for that cycle. That can only hold the other gangs one cycle longer.

The next turn comes from this cycle's grant of the gang arbiter and the OR
over the starved pairs of the half, and goes only into pair_turn_q, which
the hold reads after the flops. With the turns still in the limit flops,
make synth named the path from the buffer heads through the grant and the
next turn into four_full_q as the latest of its layout estimate. The grant
still reaches the limit flops through the lone claim in ord_full_next_o,
which the share needs. A gang of four holds the pairs from the second cycle after its flag
rises. Its hold ends one cycle after it is handed in, because its
registered term is masked by its pick in the cycle after the grant. The
turn holds the gangs of four from the cycle after the grant, so no second
gang of four can follow the first while decode sees a pair of the half
starved. A gang claims only while it is ready in the masked readiness of the
gang pick and its scheduler shows its starvation flag. Its claim reads its
hold flop, the registered limits of its member slices (ord_full_q) and
stalled_q, all of them flops. The three limit flops of the hold
(four_full_q, pair_full_q) see only the next cycle's limits. The registered
starvation terms and four_hold_q add 97 flops. When the turns were first
added, decode synthesized alone (make synth-unit UNIT=gsc_decode) had 11
more flops and 313,294 cells against 312,191 without them, none of its
failing endpoints was a hold, turn or stall flop, and its worst paths
started at kill_i in both runs.

gsc_decode_issue asserts the hold of every ready gang against the
registered values of the same cycle. A gang of four is held exactly when its
head takes the LSU path and some slice shows its limit or a half has the
turn (ord_full_q or pair_turn_q not zero). A pair is held exactly when its
head takes the LSU path and one of its two slices shows its limit, or when a
gang of four has starved (four_starved_q, the registered OR over the gangs
of four that decode sees starved) while the pair's half has no turn and no
slice is stalled. It also asserts every registered starvation term against
the present one. A registered term that is not masked matches the present
one unless the head was dropped, and a present term lacks its registered
copy only in the first cycle of its flag. Every slice that decode claims has
a member of a ready gang whose scheduler shows its starvation flag.

Register r of the warp in slot w lives in bank (r + w) mod 4 at row
base(w) + r/4. Each bank is a single-port RAM of 256 rows of eight 39-bit
codewords and serves one access per cycle. The bank arbiter grants one
pending read (any collector, oldest first), the head of the bank's write
queue, or the head of the bank's scrub queue. A collector reads each
distinct source register once, so a three-source FMA costs three reads and
one write of the four bank accesses per cycle. Inside gsc_collector the bank
arbiter is gsc_coll_arb, and the return of the reads (tag pipeline, SECDED
decode, operand fill and ECC events) is gsc_coll_read.

All three kinds of request age, and one that has waited its limit goes ahead
of everything that has not. In a cycle in which no locked sequence holds the
bank, the grant goes to the first of these:

#. the oldest read, once a read of the bank has waited ReadAgeLimit (8)
   cycles,
#. the write queue's head, once it has waited WriteAgeLimit (16) cycles,
#. the scrub queue's head, once it has waited ScrubAgeLimit (16) cycles,
#. the write queue's head, while the queue holds more than half of its eight
   entries,
#. the oldest read,
#. the write queue's head,
#. the scrub queue's head.

A write is never granted in the cycle after another write, because the
queue's head and count move only when the bank executes the first one. Each
bank counts the cycles in which its oldest read waits while the bank grants
something else, and every read grant restarts the count. The write and scrub
counts run while their queue's head waits and restart when it is granted, so
after an aged grant the next head of that queue starts again from zero. Aged
requests therefore come at most once per limit, and no kind can starve the
others.

Without read aging a stream of partial writes could hold a bank that is more
than half full for as long as the pipes keep it there, because each
read-merge-write holds the port for two cycles. With it, the bank's oldest
read is granted within 10 cycles (8, plus the two held cycles of a scrub
granted just before), and the third of three same-bank sources of the
oldest collector within 32. For example, a bank that serves partial writes
back to back grants a waiting read in its ninth cycle, then four more writes,
then the next read. The scrub's limit and the bounds that follow from it are
explained under Scrubs below.

Aging does not change how full a write queue can get. The pipes reserve
a queue slot at dispatch from six credits per bank, which come back when the
bank pops the entry, and the LSU writes only into its own two entries, so a
queue never holds more than its eight entries whatever the arbiter grants.
An aged read or scrub only slows the drain. A bank that serves partial writes
still pops at least four in every nine cycles, less two for each aged scrub,
which takes three bank cycles at most once in 20 cycles.

A collector with all operands dispatches to its pipe after reserving a slot
in the destination bank's write queue, because the pipes never stall. Each
pipe takes its oldest ready collector, and the INT pipe reserves first, then
the FMA and the SFU pipe. The three picks stay one-hot, and a later pipe's
credit check compares its write bank, as a one-hot vector, with the banks
that the earlier picks reserve, so the FMA and SFU picks do not wait for the
INT pick to be encoded and looked up. For example, when the INT and FMA picks
both write bank 2 and the bank has one credit left, the FMA collector waits
for the next cycle.

Every pipe request and register writeback carries the CTA slot of its warp.
A bank drops a write (full or read-merge-write) whose CTA is dead at the cycle
it would reach the array. It still pops the queue entry and clears the
scoreboard bit, and a dropped read-merge-write still reads the row, so the
bank lock keeps its usual two cycles. A collector that holds an instruction
of a dead CTA sends nothing and is freed once no read of it is in flight and
it holds no scrub (see Scrubs below). Without a held scrub that is at most six
cycles after the dead bit rises. An assertion in the
register file checks that every row write comes from a slot of the CTA that
owns the row (taken from warp initialization). Scrubs are exempt because they
only rewrite codewords of the row they read.

Both the collectors and the register file report per warp slot whether
anything of the slot is still in the slice, registered, as busy_slots_o. For
the collectors that means an occupied collector or a dispatch register, and
for the register file a write queue entry, a writeback being pushed, or a
read-merge-write in progress. They are meant for the CTA unit, which frees a
CTA only once they have stayed low for two samples.

Each bank's returning read gives at most one ECC record (gsc_coll_err): a
consumed double-bit lane first, then a corrected lane, then a double-bit lane
that the instruction does not consume, each naming the lowest such lane. The
reads of every bank are a record source of their own toward RAS, so a slice
can report four records in one cycle and none waits for another. A record
passes two registers and leaves two cycles after the read returns, while the
kill request of a consumed double-bit lane leaves after one. The second
register only delays, which keeps a kill's record one cycle behind its request
at gsc_cta. When several records that kill one CTA reach gsc_cta in one cycle,
its first error takes the one of the lowest slice, and within a slice that of
the lowest bank. For example, an FFMA of slot 0 whose r1 (bank 1) and r2 (bank
2) both hold consumed double-bit lanes, read in one cycle, gives two
RF_UNCORRECTED records in one cycle. Both go to the FIFO, and the CTA's first
error names the read of r1.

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
operations finish in stage 2. A multiply is reduced there to a sum and a carry
row, with the signed correction of MULHI as two more rows, and stage 3 adds the
two rows and the SAD sums.

The FMA pipe multiplies in stage 1, adds in stage 2, counts leading zeros in
stage 3, and normalizes, rounds and packs in stage 4. Its multiplier always
reads the raw operand mantissas and stops at a sum and a carry row, which
stage 2 adds into the window, so no carry-propagate adder follows the operand
ports. For FADD, HADD2, I2F and U2F the second factor is a power of two, so the
product is taken from the first operand after the array and the operand select
stays out of the multiplier's path. Stage 1 also computes the addend shift and
registers it as two one-hot digits beside the addend mantissa. Stage 2 places
the addend with two levels of AND-OR and inverts it for an effective
subtraction.

Stage 2 forms the sum or difference and the reversed difference from one
carry-save row. The two differ only in the carry-in, because with the addend A
inverted, T = P + ~A gives P - A as T + 1 and A - P as ~T. The middle of the
window, where the product lies, is added in blocks that are formed for both
carries. Below it only the addend takes the carry-in, and above it the result
is the addend or the addend plus one, a choice that stage 3 makes together
with the pick by the borrow. When the product lies wholly below the addend,
stage 2 takes both results from the addend alone and the product only sets
the sticky bit. Compares, min, max and float-to-integer conversions take stages
1 and 2 and are carried to the output.

The SFU reduces the argument in stage 1 and reads its tables in stage 2. Stage
3 reduces the polynomial terms to a sum and a carry row and stage 4 adds them.
Stages 5 and 6 normalize, round and pack.

The three pipes share their arithmetic blocks, which sit in rtl/common. The
INT and FMA multipliers, the FMA's window row and the SFU's polynomial terms
are reduced by gsc_carry_save_array. The INT product, the middle of the FMA
window and the SFU sum are added by gsc_carry_select_adder. The FMA
normalization and the SFU's argument reduction and LG2 result count leading
zeros with gsc_leading_zeros. In simulation each block checks its result
against a plain reference.

Each slice's pipes report which warp slots have work in them, in a registered
vector (busy_slots_o of gsc_exec). A slot's bit is set from the cycle after its
request reaches a pipe input until the cycle after its writeback leaves the
pipe, for every request, with or without a register write. An SFU instruction
stays in it for all four passes. For example, an INT request in cycle 10
writes back in cycle 13 and shows in the vector in cycles 11 to 14.


A register write whose lane mask is not full is a read-merge-write: the bank
reads the row, replaces the written lanes with new codewords, keeps the raw
stored codewords of the other lanes, and writes the row back while holding
its write queue, so nothing else writes the row in between. A scrub is a
locked read-correct-write of the same kind. It re-reads the row, rewrites
only codewords that still show a single-bit error, keeps every other codeword
raw, and skips the write when none is left. A scrub queued on stale data can
therefore never overwrite a newer value or give an uncorrectable lane valid
check bits. The scoreboard bit clears when the row is written.

A row clear is newer than any scrub as well. Register rows are cleared for a
new CTA by dropping their valid bits, so that they read as zero, and a queued
scrub shows in no slot's presence, so its CTA can be freed and the row
cleared while the scrub still waits. A scrub therefore writes its row back
only if the row's valid bit is still set in the rewrite cycle and no clear
reaches the row in that cycle, and a scrub never sets a valid bit. A scrub
that reads a cleared row sees zero and writes nothing anyway. For example,
when the scrub of row 40 reads the row in cycle c, the clear of a new
placement drops the row's valid bit in cycle c+1, and the rewrite in cycle
c+2 is skipped, so the new CTA reads zero and never the freed CTA's data.

Scrubs
~~~~~~

A read that returns with a single-bit error in any of its eight lanes,
consumed or not, asks for a scrub of its row in the cycle it returns, two
cycles after its read command. Each bank has a scrub queue of four rows
(ScrubDepth) in the arbiter. No scrub is ever dropped. We build no overflow
sweep, because a sweep is only needed where scrubs can be lost.

The scrub enters the queue at once when the queue has room and no earlier
scrub of the bank is held outside it. Otherwise the collector that made the
read holds it: the collector sets a held bit for that source, keeps the
corrected operand that it has just latched, and neither dispatches to a pipe
nor requests the ordered path until all of its held bits have cleared. A
member of a gang that holds a scrub therefore also keeps its group's ordered
instruction back, because the group is granted only when every member
requests it. The row to scrub is the source's row, which
the collector keeps with its instruction anyway. The collector never reads
the register again. Its read has been granted, so the WAR hold on the
register is gone, and a later instruction may already have written it. A
second read would hand that newer value to the older instruction, with no
error reported.

In every cycle in which a bank's queue has room, the arbiter moves one held
scrub of that bank into it, from the oldest collector that holds one and,
within that collector, from its lowest source, and tells the collector which
held bit to clear. A held scrub goes ahead of a scrub that a read asks for in
the same cycle, and that one is held in turn. Held scrubs therefore enter
oldest collector first, except that a younger collector's held scrub can
enter in the very cycle in which an older collector's corrected read returns
and is held. A collector of a killed CTA is freed only once its held bits are
clear, so a kill loses no scrub either.

The hold starts in the cycle in which the read returns, so the collector
cannot dispatch with the returning operand in that cycle either. Whether the
queue takes the scrub depends only on registers (the queue's count and the
held bits), so the hold adds only a few gates to the dispatch path, and a
corrected read whose scrub is queued at once costs no cycle. A held
collector is busy like any other, so it shows in the slot presence and in the
collector stalls.

For example, bank 2's scrub queue is full during a burst of upsets when
collector 5 reads r9 of warp 3 and finds lane 4 corrected. The RF_CORRECTED
record goes out as usual, collector 5 sets its held bit for that source and
keeps the corrected r9. When the bank grants the head of its scrub queue, the
oldest held scrub of bank 2 enters the queue in the next cycle. If that is
collector 5's, collector 5 can dispatch in the cycle after.

The bounds in the Interface document (Scrubbing) follow from the grant
order. A scrub queue's head waits ScrubAgeLimit cycles to age and is then
granted within three more, because at most one partial write with its lock
cycle and one aged read can still go first. The next head starts from zero in
the cycle after the grant, so while the queue is not empty a scrub leaves it
at least once in every 20 cycles. We chose a limit of 16 to keep a held
collector's wait far below the WATCHDOG limit (with 64 it would be 1,636
cycles). The cost is the three bank cycles of an aged scrub, at most once in
20 cycles and only after an upset has been found.

The arbiter's busy output covers every queued scrub from the cycle it is
queued to the cycle in which the bank rewrites the row, two cycles after the
scrub command. The last of those cycles has no command and no held port, so
the arbiter keeps a flag per bank for it. A held scrub sits in a busy
collector. The collectors' busy output, and with it the core's idle bit,
STATUS.quiesced and the local reset's wait for idle, therefore never runs
ahead of a scrub's write.

Ordered path
~~~~~~~~~~~~

Memory, shuffle, barrier, branch and exit instructions leave the collectors
on the ordered path, in program order per warp and one group per cycle for
the whole core. A joined gang's members leave in the same cycle, so the LSU
and the divergence unit always see a whole gang. A collector that holds such
an instruction requests its group (slot, slice set) from the arbiter in the
gang manager (gsc_gang_arb) with two flags in ord_req_t: lsu, set for
everything but a branch, and credit, set for a branch, a barrier and an exit.
The grant register and the presented group (ord_gnt_t, ord_group_t) carry
the credit flag on to the divergence unit.
The arbiter grants one group per cycle, round robin over every slot and slice
set, and the member collectors present their lanes in the cycle after the
grant. A group is eligible when all of these hold:

* every member collector requests it with the same slice set,
* its CTA is not dead,
* the LSU input is ready (ready_o of gsc_lsu), unless the group is a branch,
* every member slice has an event credit left, if the group takes one,
* no credit claim of another group covers one of its slices.

A branch group therefore never waits for the LSU. It competes with memory
groups only for the one grant per cycle, and while the LSU is not ready
every grant is free for branches. Branch groups do not enter the LSU.
Barrier, shuffle and exit groups still need the LSU input ready, so their
order with memory stays as it was: a barrier arrives at its CTA's barrier
when it passes the LSU input, after the warp's earlier shared accesses
(replays included) are done and its earlier global stores are queued, and
an exit is granted only when the LSU input is ready.

Program order needs no new rule. After a load, store or shuffle a warp
issues nothing until the instruction has passed address check, and fetch
stops after a branch, barrier or exit until the divergence unit has resolved
it. A warp therefore has at most one ordered instruction in the collectors,
and a branch is granted only after every earlier ordered instruction of its
warp has left them. gsc_collector asserts that no two collectors of a slice
hold ordered instructions of the same slot.

A joined gang still issues no branch while an earlier load of the gang has
pieces waiting for their L1 lookup. A split-check load ends its fetch pair
and leaves the gang's context in the Ctrl state until the LSU's decision, so
the branch behind it is not even fetched before the load split is decided
with all members at one PC. Loads that are not split-check never split the
gang. gsc_diverge asserts that a ganged branch is never presented while a
member is armed for a decision.

Event credits
^^^^^^^^^^^^^

Branch, barrier and exit groups become table events, and each slice's event
input takes at most one resolution per cycle. One grant per cycle already
gives that at presentation, but a park, initialization or re-join that has
waited its limit at the table's select stage goes ahead of the resolutions
(see Table storage), and they then wait in the slice's resolution queue. To
keep that queue from overflowing, gsc_gang_arb keeps four event credits per
slice (event_credit_q). A granted group with the credit flag takes one
credit in every member slice, also in a member slice whose warp has exited
and presents no lanes. The table's event select (gsc_diverge_select) raises
credit_o for a slice in the cycle in which an entry leaves its queue or goes
from res_q straight to the select stage, and gsc_diverge passes it to the
arbiter (event_credit_o),
which adds it to the count in that cycle. The
round trip from the grant decision to the select stage is four cycles
(grant register, presentation, res_q, select), so four credits let a slice
take a resolution in every cycle while no request is forced.

A ganged event group needs a credit in every member slice in the same cycle,
which lone branches of its member slices could keep taking. Each ganged
candidate (slot and pair or gang of four) therefore counts the cycles in
which it meets every condition but credits, and the count is kept until the
group is granted or its CTA dies. At 16 the lowest such candidate claims its
slices (credit_claim_q). A claim does not block other groups. It reserves
one credit in each claimed slice, so from the next cycle on another group
that takes a credit there is granted only while more than one credit is
left. One claim is held at a time, and it ends when its group is granted or
its CTA dies. Lone groups never claim, because they need one credit and the
round robin already brings them their turn. For example, an exit pair in
slices 0 and 1 that holds the claim while a store stream closes the LSU
input does not stop the lone branches of slices 0 and 1, which keep being
granted with three credits per slice while the pair waits for the LSU.

Every credit taken is returned exactly once. Every member slice of a
granted event group makes exactly one entry in its res_q at presentation,
taken from the group's credit flag and not from the lanes. The entry is
void when the slice presents no lane (its collector was flushed by a kill),
its warp is not running or is dead, or the lane's CTA is not the slot's.
A void entry passes res_q and the queue like a resolution, and when it
reaches the head of the queue it leaves and returns its credit without
taking the select stage. A kill or halt turns the queued resolutions of its
warps into void entries in the same way. Exactly one entry leaves a slice's
queue per cycle, void or not, which matches the one-bit credit return.
gsc_diverge asserts that every member slice of a presented event group makes
an entry, and gsc_core asserts that, per slice, the credits left plus the
entries in flight (in the grant register, the presentation, res_q and the
queue) always make four. The
counts, the grant registers, res_q and the queues are all on the core reset,
so a local reset takes every slice back to four credits and an empty queue
in the same cycle. It comes after quiesce, when no resolution is in flight.

Quiesce stops issue but not the ordered path, so collectors drain and every
granted resolution completes. gsc_diverge adds the slot of every branch,
barrier or exit lane presented in a cycle to the busy vector that it
registers, so a resolution
shows in event_busy_o from the cycle after its presentation until its event
has left the load stage, void entries included. The collector keeps its slot
in busy_slots_o through the presentation cycle, so the slot is never missing
from both reports, and the CTA drain and the core's idle bit (which
STATUS.quiesced waits for) see every resolution in flight. Void entries
count in event_busy_o until they leave the queue, because they still hold
their credit. The warp's own context does not see them, so a void entry
never hides a context that is ready. gsc_core asserts that every slice has
its four credits back whenever the core is idle.

Issue performance events
~~~~~~~~~~~~~~~~~~~~~~~~

Each slice scheduler puts every cycle into at most one of three performance
events, which RAS adds up in PERF_STALLS, PERF_MEMSTALLS and PERF_HOLDS. The
events use these signals of the slice in the cycle:

============== ==============================================================
Signal         Meaning
============== ==============================================================
issued         the issue stage hands an instruction to the collectors
               (issue_o.valid)
stage waits    the issue stage holds an instruction that neither leaves nor
               is killed, because a member slice has no free collector
               (stage_q.valid and not go_i)
held           an eligible lone head is held by the share gate, or a joined
               gang with a member here has a ready LSU-path head held by
               decode (sched_gang_held_here_o or sched_gang_held_other_o)
full share     a held lone head is held while ord_throttle is set, rather
               than by a claim alone, and a held gang head is held by the
               limit of a member slice that is not stalled, or by a gang
               that is held in that way
backlog        the LSU input holds a group that it has not dispatched, in its
               skid buffer or in a dispatch stage that waits (backlog_o of
               gsc_lsu_input, registered)
============== ==============================================================

The first row that applies gives the event:

============ ================ ==================================================
Event        Counter          Condition
============ ================ ==================================================
stall        PERF_STALLS      nothing issued, and the stage waits, or no
                              collector of the slice is free while an eligible
                              head (held or not) or a gang instruction is there
memory stall PERF_MEMSTALLS   nothing issued, the stage empty, no unheld
                              eligible head and no gang instruction, at least
                              one head held, every held head a load or store
                              held by a full share, and backlog
stall        PERF_STALLS      nothing issued, the stage empty, no unheld
                              eligible head and no gang instruction, and at
                              least one head held (a held shuffle, barrier or
                              exit, a hold by a claim, or no backlog)
hold         PERF_HOLDS       issued, and a head of the slice was held in the
                              same cycle
none         (none)           every other cycle
============ ================ ==================================================

A stall thus counts a cycle in which a free collector would have let an
eligible head issue, and a memory stall one in which only the LSU kept a
load or store back. Because every member slice of a waiting gang
instruction holds it in its own issue stage, and every member slice sees
the gang's held head, a gang blocked by one member slice counts a stall, or
a memory stall, in every member slice. A hold is not a lost cycle, so it is
the only event of an issue cycle and tells how often the share was binding
while other work went on. A cycle with an empty stage and an unheld eligible
head is none, because the pick fills the stage in that cycle. For example,
with a gang of four at slot 3 whose instruction waits in all four stages
because slice 1's collectors are full, slices 0, 2 and 3 each count a stall
even though they have free collectors. gsc_sched asserts that the three
events are never raised together. The collector-stall figure of a run is
PERF_STALLS divided by PERF_ISSUES.

Watchdog
~~~~~~~~

Each scheduler keeps two wait counts per warp slot, a 7-bit starvation count
that saturates at 64 for the claim and a 16-bit watchdog count compared with the
WATCHDOG register. A slot is waiting while it is ready or, for a gang's
leader slot, gang ready, held heads included. Its head is held by memory
backpressure when the head takes the LSU path, it is held by a full share
(as defined above, so a hold by a gang's claim alone does not count, nor
does a gang head held only by the pairs' turn or by a stalled slice), and
the LSU
input has a backlog. Those are the cycles in which the head can go on only
once the LSU, and behind it the AXI port, takes more work. A lone head held
by the claim of a gang is held by memory backpressure too when that gang's
own head is held by a full member share and the LSU input has a backlog,
because the claim then lasts only as long as the memory backpressure.

=============================================== ================== ==============
Cycle of the slot                               Starvation count   Watchdog count
=============================================== ================== ==============
issues (lone pick or gang load)                 cleared            cleared
slot initialized                                cleared            cleared
waiting under quiesce                           counts             holds
waiting, head held by memory backpressure       counts             holds
waiting otherwise                               counts             counts
not waiting, killed included                    cleared            holds
=============================================== ================== ==============

The watchdog count of a warp therefore clears only when the warp issues,
when its slot is initialized for a new warp, and on a local reset, which
resets the whole core and the schedulers with it. A held head stays waiting
until it issues or its CTA is killed, so the watchdog count of a warp held
by memory backpressure stands still, and a starvation on the ordered path
under a running LSU still reaches the limit. The starvation claim keeps
counting held heads. For example, a warp whose store has been held for 300
cycles with the share full and the skid buffer of the LSU input occupied
keeps a watchdog count of 300 for as long as that lasts, goes on from 300
once the LSU input empties, and starts again from zero after the store has
issued. In the same way a warp that is ready when quiesce starts keeps its
count through the quiesce and goes on from it afterwards. A warp that waits
in decode's memory wait (a load or store not yet past address check, or in
precise mode not yet complete) is not waiting. Its count was cleared when
the load or store issued. A stalled AXI port behind it is reported by the
LSU's AXI_STALL record.

A slot that reaches the limit gives one WATCHDOG record, and the next one
can come only after its count has cleared.

The signals that carry these rules between units are listed below.

======================= ============================ ================================================
Signal                  From, to                     Meaning
======================= ============================ ================================================
ord_req_t.lsu           gsc_collector, gsc_gang_arb  per slot, the request needs the LSU input ready
ord_req_t.credit        gsc_collector, gsc_gang_arb  per slot, the request takes an event credit
ord_gnt_t.credit        gsc_gang_arb, gsc_diverge    the granted group holds a credit of every member
event_credit_q          gsc_gang_arb                 per slice, event credits left (0 to 4)
credit_claim_q          gsc_gang_arb                 a ganged candidate claims its slices' credits
event_credit_o          gsc_diverge, gsc_gang        per slice, an entry has left the queue (returns
                                                     one credit)
backlog_o               gsc_lsu_input, schedulers    the LSU input holds a group it has not
                                                     dispatched
gate_q                  gsc_sched                    the share holds LSU-path heads in this cycle
sched_gang_held_o       gsc_decode, gsc_sched        per leader slot, like gang ready, the gang's
                                                     ready LSU-path head is held by a full share
                                                     (as the performance events define it)
pair_turn_q             gsc_decode_issue             per half, the pairs go ahead of the gangs of
                                                     four at the share
four_starved_q          gsc_decode_issue             some gang of four with an LSU-path head has
                                                     starved
stalled_o               gsc_sched, gsc_decode        the issue stage has waited 64 cycles for a free
                                                     collector of the slice
sched_gang_held_here_o  gsc_decode, gsc_sched        per slice, some joined gang with a member here
                                                     has its head held by a full share
sched_gang_held_other_o gsc_decode, gsc_sched        per slice, some joined gang with a member here
                                                     has its head held otherwise, or held by a full
                                                     share with a head that is not a load or store
perf_evt_t.memstall     gsc_sched, gsc_ras           memory stall of the slice in this cycle
======================= ============================ ================================================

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
gang's ordered groups, with no lanes, and a branch there leaves it alone.
gsc_diverge asserts that a ganged branch holds no lanes of a warp outside a
gang. Dead warps are exempt, because a group presented in its CTA's kill
cycle reaches res_q a cycle later, when the kill has already cleared the
gang entry, and the table drops that resolution. The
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
of four uses pair 0). The CTA unit initializes a gang's leader first and its
members in the cycles after it, one per cycle. Each warp initialization
names the slices of its gang's members, and an entry stays forming, with
fetch held for its members, until every named member has been initialized.
Gaps between the members' initializations therefore do no harm. While the
entry forms, the divergence unit treats each member as a lone warp, so an
advance of the leader's warp moves a member only once the entry has joined,
or when the member owes that advance after a ganged resolution, which its
initialization clears. An old advance still queued for the leader's warp is
dropped when the leader is placed (see Table storage), before the entry can
join, so it never reaches a new member. gsc_cta_place asserts that no member is initialized before its leader in
the same placement, and gsc_diverge_warp asserts that no advance reaches a
context between its initialization and the load of its initialization
event, unless the context owes it. The entry has one parity bit and is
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

The select stage is a module of its own (gsc_diverge_select), which holds
the pending requests and the resolution queue and hands the chosen event to
the rest of the table (gsc_diverge_table). Resolutions from the ordered path
go first. They reach the select stage
from res_q, or from the slice's four-entry resolution queue when one is
waiting there, oldest first. Parks, initializations and re-joins wait as a
pending bit per slot and take the free cycles, in round-robin order picked a
cycle ahead. A picked request that has waited seven cycles goes ahead of the
resolutions, which wait in the queue meanwhile, unless a resolution of its
own slot is queued, which keeps the events of a warp in order. That
resolution leaves within four cycles, because the queue holds four. A
picked request is therefore served within eight cycles, or twelve behind a
resolution of its own slot, and with the round robin over 32 slots no
request waits more than 384 cycles. The queue never overflows, because
every resolution in it holds an event credit (see Event credits). The
context stays invalid from the event until the load stage loads it, so the next event of a warp always reads the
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
record. Both records name the instruction whose event read the row. A
resolution carries only the fall-through PC, so the write stage steps it
back by one instruction to the branch, barrier or exit, and a park or re-join
names the context PC taken at the select stage. The context PC at the time
of the record would be wrong, because the load stage has already moved it
past the branch. Initialization writes the row without reading it. A kill or halt sets
the warp's dead bit and drops its pending and in-flight events, so none of
them writes the row or loads a context, and the bit clears with the next
initialization. A dropped resolution in the queue stays there as a void
entry until it has returned its credit. The unit reports per warp whether an event is pending or in
the pipeline (event_busy_o), for the CTA unit's drain.

Decode sends its advances one per cycle, in round-robin order over the
warps, so the resolution of a control instruction can reach the table before
the advance of the pair that holds it. The context then owes that advance
and ignores it when it arrives. After an exit the owed advance can still
wait in decode when the CTA has drained and the slot is placed again,
because the drain does not wait for it. Decode therefore drops a warp's
queued advance when the warp is placed or killed, also in the cycle in which
the advance is picked. Otherwise the old advance would move the new warp's
context PC past the old exit before the initialization event reads it at the
select stage, and the new warp would start there. Freeing the CTA leaves
the queued advance alone. Until the slot is placed again it can still reach
the old context, which owes it and ignores it. A lone warp placed in a slice
of an old gang never takes the old leader's advance, because it is in no
joined entry and its initialization clears anything it owed.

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

An arrival can still come out of the LSU input after its warp has halted.
For example, split A of a warp waits at the barrier behind a scattered store
in the LSU input while split B halts on an invalid opcode. gsc_cta_barrier
therefore keeps a halted bit per warp slot, set by the halt and cleared at
the slot's next initialization, and ignores the arrivals of a halted warp.
Each member slice of a gang has its own bit, so only the halted members'
threads are ignored.

Load-store unit
---------------

Groups arrive from the ordered path into a three-entry skid buffer, or go
straight to address generation when the buffer is empty. The gang manager
samples ready_o and its group arrives up to two cycles later, so the LSU
raises ready_o only when the buffer has room for every group that the last
two ready cycles may still bring, plus one. Three entries cover that round
trip, so while address generation takes a group in every cycle the buffer
stays empty and ready_o stays high. The entries are three named registers
rather than an array, because synthesis would read an array of this size as
a RAM. Buffered groups count in the CTA's busy output like any other work. Branch groups never reach
the input, and exit groups need ready_o but are not buffered. The input
reports a backlog (backlog_o, registered) while its buffer holds a group or
its dispatch stage holds one that cannot leave, which the schedulers use for
the memory stall and the watchdog.

Address check comes first: a misaligned address or a shared address outside
the CTA's allocation faults the group before any lane takes effect. The
address adders and checks are built twice, once for the buffer head and once
for the arriving group, and the buffer's valid flop selects the result, so
the adders start from registers rather than from the select of a group of
about 2,200 bits. The shared range test does not wait for the address sum.
It compares the low 17 bits through one three-input sum (operand plus offset
minus the CTA's size) and tests the upper 15 bits of the sum for zero
without a carry chain, once for each carry into them, and the carry of the
low sum selects the result. Global
accesses are coalesced into 128-byte line pieces, one piece per cycle into
the L1. Shared accesses go to 32 banks of 512 SECDED words, one word per bank
per cycle, with a broadcast for equal addresses, and conflicting lanes replay
in later cycles. In the cycle after the read the check registers which
lanes read a corrected word and which an uncorrectable one, with every
bank's syndrome, and a cycle later the record names the lowest lane of its
class while the instruction is still held. Scrubs of shared memory are described below.
Shuffle uses the shared-memory crossbar
without an array access. Global load data is collected in the load return and written to the
destination register only after the pieces that hold it have returned
without error, so a faulting load leaves its registers untouched. An
ordinary load writes its whole group in one writeback. A split-check load
(below) is written back member by member.

The coalescer holds one global instruction and gives up one piece per cycle,
made of the remaining lanes that share the line of the lowest remaining lane.
Both of its handshakes are registered, with a spare entry on each side, so
that a ready never crosses more than one unit boundary in a cycle. We do this
because the L1's piece_ready_o comes late from the stall decision of its
lookup, and the coalescer's own "last piece" test (lowest lane, its line,
and a compare of every lane) is late too. Passed on combinationally, either
would reach the input's dispatch registers and the load return's slot tables
in the same cycle.

* Toward the input, instr_ready_o is a flop that is high while the waiting
  entry is empty. An instruction that arrives while another is held waits
  there, and moves up in the cycle in which the held one gives up its last
  piece. An instruction arriving when nothing is held, or in the cycle of the
  last piece, goes straight to the held register. An instruction with no
  active lane has no piece, so it is taken and dropped in its arrival cycle
  and never waits. With one-piece instructions, while the L1 takes a piece
  in every cycle, the waiting entry stays empty and the coalescer takes one
  instruction per cycle. While an instruction of several pieces is held,
  the next one fills the entry, and instr_ready_o is low from the following
  cycle until the entry moves up.
* Toward the L1, pieces wait in a queue of two entries. A piece is issued
  only when the queue had a free entry at the start of the cycle, and
  piece_ready_o only pops the queue. While the L1 takes a piece in every
  cycle, the queue holds one piece and a piece is issued in every cycle.
  When the L1 stalls, one more piece is issued into the spare entry and the
  coalescer then waits. After the stall the L1 takes the two queued pieces
  in consecutive cycles, and the coalescer issues again in the second of
  them, so the L1 sees no gap.

An instruction therefore leaves the input no later than with a
combinational ready, because the waiting entry has already taken the
instruction that a combinational ready would have taken a cycle later. The
waiting instruction and the queued pieces count in the coalescer's busy CTAs
and its empty flag, so barriers, kills and quiesce wait for them as for the
held instruction.

The load return's allocation ready also reaches the input's dispatch in the
same cycle, and it depends on whether the dispatched instruction has a lane
(a split-check load with no lane is decided at allocation). The input
therefore registers that test beside the dispatched instruction
(instr_no_lane_o), and the load return reads the flop instead of comparing
the 32 mask bits.

Every global load or store holds one of 32 instruction slots until its last
piece has returned. Returned load words wait in one 32-row 1R1W RAM per lane
(row = slot), each word with its own SECDED code. A piece writes only the
lanes it serves, and every write is a whole row of one lane RAM.

The L1's deliveries, first lookups and write completions reach the load
return a cycle later through one register, which also holds the slot of each
decoded one-hot. Each slot's piece counts therefore read flops of their own.
Decoded behind the register, the slot number fanned out to all 32 counters
and was the load return's worst path (-267 ps on the path report of make
synth-unit UNIT=gsc_lsu, and +359 ps for the counts with the one-hot
register).

Finished slots go through three stages, so that one load completes per cycle.

* Pick. A priority encoder chooses the lowest slot that is ready to finish,
  leaving out the slots held by the next two stages. Everything the later
  stages need (the action, the members and lanes to write, whether this is
  the slot's last finish, its warp and CTA) is taken from the slot tables
  through the one-hot pick and registered, so no later stage decodes the
  slot number.
* Read. A store or the slot of a killed CTA is released here, and a precise
  store sends its memory pass. A load reads all its lane RAMs at its slot in
  every cycle it spends here, and moves on to the finish stage in the cycle
  that stage frees.
* Finish. The row is decoded on its way to the writeback register, or the
  fault is raised. In its first cycle the stage takes the row straight from
  the RAM outputs, and it keeps a copy (32 codes of 39 bits) for the cycles
  in which the writeback waits, because the read stage is by then reading
  the next row.

We read in every cycle so that the read enable of the 32 lane RAMs comes
from registers. With the read tied to the finish stage freeing, the write
queues' ready reached the macros' read enable and was the LSU's worst path
in the full build.

A store takes no cycle of the finish stage. For example, a stream of L1-hit
loads finishes one load per cycle while the writeback register takes one
group per cycle, and a load that waits for the writeback register holds the
next one in the read stage.

A single-bit error in a lane of the mask is corrected and recorded as
RET_CORRECTED. A double-bit error drops the whole result, so the destination
stays pending, and the LSU records RET_UNCORRECTED with the interrupt and
raises a kill request for the CTA, as an uncorrectable shared-memory word
does. The record's address holds the slot, and both classes count with the
shared-memory ones. The slot is released without waiting for the check. The
writeback register throws a dropped result away. The check results of all
lanes are registered before the record picks its lane, so the record and the
kill request leave two cycles after the writeback. The next load waits in the
finish stage until that record has been taken, which keeps room for its
own. The memory pass of a load in precise mode leaves a cycle after its
writeback, so that it can be withheld from a dropped result.

The L1 holds 32 KB in 64 sets of four ways of 128-byte lines. It is
write-through with no write allocate, and tags and data carry parity. The
tags of a set's four ways share one RAM row, so an allocation writes the whole
row back, with the row written in the cycle before forwarded to it. Misses
allocate one of 64 MSHRs, each owning one AXI read ID, and a later miss to the
line merges into an open MSHR. A completed fill drains one target per cycle
to the load return. A hit takes the delivery port first, and the drain also
yields to a load whose tag matches but whose data fails parity, so the
install enable does not wait for the parity check.

A parity error invalidates the failing ways, and a load goes on as a miss
that refetches the line. The L1_PARITY record leaves two cycles after the
lookup. In the first cycle we register which words of the matched way
failed and whether a tag failed, beside the piece's line, instruction slot,
CTA and lowest lane. In the second the lowest failing word is encoded, and
the issuing group and PC are read from the load return's slot tables. The
slot is freed only after the piece has been delivered or retired, so it
still holds the instruction then. The record thus adds no path from the
parity check beyond those flags.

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
RAM in the cycle after the entry before it has left the request port, while
the AXI master sends that entry's beats, and the master takes the next write
in the cycle that the last beat of the current one leaves. We wait for the
port to empty rather than read in the cycle of its handshake because WREADY
then reached the table's read enable, pointers and counts, which was the
LSU's worst path in synthesis (-611 ps on the path report of make
synth-unit UNIT=gsc_lsu, and +784 ps with the wait). The wait costs no W
beat. A write taken in cycle T
sends its beats in T+1 to T+4 at the earliest, while the next head is read
in T+1, checked in T+2 and offered from T+3. Stores that each touch a line of
their own therefore keep the W channel busy in every cycle. Only after a
piece is dropped on the port does the next one leave a cycle later than it
would with a read in the handshake cycle.

The fill line buffers, the MSHR target rows and the write table's data are
not copies of the L2, so they are SECDED-protected like the register file,
with the (39,32) code and the layouts given in the interface specification.

================= ============= ========================================================
RAM               Rows x bits   Check
================= ============= ========================================================
u_linebuf (x4)    64 x 312      drain check state, one cycle per fill
u_targets         256 x 234     on the RAM output, in each drain cycle
u_write_data      64 x 1404     first cycle of a piece on the write request port
================= ============= ========================================================

Fill drain. A completed fill is popped from the drain queue, which reads its
four line buffer rows and its first target row. The drain then spends one
cycle in a check state, in which the 32 words are decoded and the check
result is registered. This is the one added cycle of latency, and it keeps
the decoders off the install enable and the delivery. The MSHR's line and
way are copied into the drain's flops in the same state, from the
registered MSHR index rather than the queue head. The buffer outputs
hold until the next pop, so the send state decodes the same read again for
the data it installs and delivers. A single-bit error is corrected there and
gives a LINE_CORRECTED record. A double-bit error gives LINE_UNCORRECTED,
and in the first send cycle the drain returns to idle without serving a
target or installing. The MSHR's sent flag is cleared, so the read arbiter
sends a new AR under the same ID (the failed burst has fully returned by
then). The way stays reserved, and the MSHR takes merges again while it
waits. A fill with an AXI error response is not checked.

Because a fill can be read again, a fill counts as returned for the write
ordering only once it has passed its check, in the first send cycle. A store
to the line that enters while the MSHR reads again therefore waits for the
second burst, and the waiting loads never see the store's data. A draining
MSHR takes no merge.

Target rows. Each row holds the target's lanes and word offsets in six
codewords. Its instruction slot, CTA slot and member slices sit in flops
beside the row (256 entries of 13 bits, written with the row and read with
it), so a target whose row fails its check still retires its piece. The row
is decoded on the RAM output in each send cycle, and the corrected lanes and
offsets go to the load return. A double-bit error delivers the piece marked
lost, with every lane of its members so that the per-member counts of a
split-check load stay right. The load return writes no lane of a lost piece,
counts it and releases the slot without a writeback or memory pass, as for a
killed CTA. The L1 records TARGET_UNCORRECTED with the
interrupt and asks for a kill of the CTA in the flops, unless that CTA is
already dead, in which case nothing is recorded. The other targets of the
MSHR are served as usual.

Write data. An entry holds the 128 data bytes in codewords 0 to 31 and the
strobes in codewords 32 to 35, encoded when the piece is enqueued. The
piece's whole row is read before the request port. A piece then
spends its first cycle on the port in its check, in which the 36 words are
decoded on the RAM output and the result is registered, and it is offered to
the AXI master from the second cycle on. With the decoders on the handshake,
the check was the LSU's worst path in synthesis (-529 ps on the path
report), into the send register and the table's read enable. The check
cycle adds one cycle before AW when the port was idle. It costs no W beat,
because the master takes the next write only in the cycle that the fourth
beat of the current one leaves, and by then the next piece has been read and
checked. A single-bit error is corrected on its way into the AXI master's
write register. A double-bit error drops the piece on the port like a piece
of a killed CTA, so it never reaches AW, and it retires in order with an
OKAY response. The write table reports the check, and gsc_lsu forms the
WDATA record with the store's group and PC from the load return's slot
tables (the slot stays allocated until the piece retires) and asks for a
kill of the CTA.

Each of the three places has its own record source toward RAS (line_err_o,
target_err_o, wdata_err_o), since each can find an error in the same cycle
as the others and as the merged shared-memory, L1 parity and load return
source (err_o). The CTA unit's first-error field takes one LSU record per
cycle (kill_err_o). The merged source goes first there, and the target and
write data records wait one cycle in a register each behind it.

Together these rules make every load return exactly the newest older write of
its line, and keep every valid line equal to the L2's copy. Two Murphi models
check them (make model, outside CI). The message model (dv/murphi/l1_order.m)
has one line, six requests, two MSHRs, an L2 that serves reads in any order
and fails reads and writes at will, and kills that drop any store still held
in the LSU. It explores 1,217,201 states in 26 seconds (make model) and finds
no error. Without the marking of held older reads it finds the stale line of
a held load that installs its fill after a younger store had nothing to
invalidate. Without the retirement of a dropped store from the write table
it finds a younger read that waits for ever for the dropped store's answer.
The model has no CTAs, so a drop stands for the kill of the store's CTA
while every other request runs on. It leaves out the rest of a kill (the
CTA's loads and its stores already on AXI, dropped writebacks and the reads
that a killed CTA's misses may still send), other lines, more requests and
MSHRs than above, and the AW and W channels apart.

The pipeline model (dv/murphi/l1_pipe.m) runs the lookup (S1 reads tags,
data and the MSHR state, S2 acts) and the fill (F1 reads the mark, F2
installs) cycle by cycle with seven requests and three MSHRs. It explores
4,441,914 states (make model), which took 225 seconds in the last run with
other jobs on the machine, against the five-minute limit of the run. It
settled two choices that the plan leaves open:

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

We measured the LSU in its unit testbench (make unit-lsu) with a fast L2
(10 to 20 cycles) and no backpressure. The stream models the gang manager's
grant latency, and every figure is for 192 instructions of eight lanes from
16 lone warps, except where the table says otherwise. The L1-hit stream gives
each warp a line in an L1 set of its own, and the testbench checks that it
sends no read to the L2. The store bandwidth is four 32-lane stores with
every lane in a line of its own (128 writes of one word).

====================================== ================
Measure                                Result
====================================== ================
Shuffles, groups per cycle             0.995
L1-hit loads, groups per cycle         0.995
Split-check L1-hit loads, gangs of two 0.995
Stores, groups per cycle               0.291
W beats per cycle                      1.000
====================================== ================

The split-check row is 192 loads from the eight gangs of two, with both
members in one piece. Every member hits, so each load finishes once. The
testbench fails if shuffles fall below 0.95 groups per cycle or either load
stream below 0.9. Stores are bound by the four W beats of each line write.
For comparison, the former two-entry input buffer held shuffles to 0.664,
and the former load return, which took two cycles per load, gives 0.591 for
both load streams of this testbench.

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

Shared-memory scrubs
~~~~~~~~~~~~~~~~~~~~

Shared memory scrubs a word inside the load that corrected it, so there is no
scrub queue and nothing to drop. The shared-memory block holds one
instruction at a time, and it runs the load's scrubs as extra passes, the way
it replays conflicting lanes, before it takes anything else.

An access pass reads its banks in cycle t, and in cycle t+1 the check sees
their words. In that cycle the load marks every lane that the pass read from
a bank whose word shows a single-bit error, in a lane mask kept beside the
pending mask. Lanes that share the word (a broadcast) are all marked. When
the last access pass (cycle L) has been checked, a load with any lane marked
runs scrub passes, the first in cycle L+2. A scrub pass takes two cycles and
uses the conflict rule of the access passes: each bank takes the row of its
lowest marked lane, and every marked lane on that row is served. In the
first cycle each of those banks reads its row. In the second it writes the
word back corrected if it still shows a single-bit error, and otherwise
leaves it as it is. The served lanes' marks then clear, and passes follow
back to back until none is left, so pass k reads in cycle L+2k and rewrites
in cycle L+2k+1. A bank never has more marked rows than the load had access
passes, so a load runs at most 32 scrub passes.

A scrub pass gives no record and moves no counter. A word that has taken a
second flip since its read shows a double-bit error and is left raw, so the
next read reports it. The load's writeback, or its drop after an
uncorrectable lane, waits until the scrub passes are done, and the block
takes no instruction and no granule clear before then. A load of a killed
CTA still runs its scrub passes. Stores read nothing and never scrub.

For example, a load whose 32 lanes fall in 16 banks, two lanes per bank in
rows 3 and 7, takes two access passes. If lane 0 (bank 5, row 3) and lane 21
(bank 5, row 7) read single-bit errors, two scrub passes follow, row 3 of
bank 5 in cycles L+2 and L+3 and row 7 in cycles L+4 and L+5, and the
writeback is offered from cycle L+6.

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
takes one finish like any other load. Each finish takes one cycle of the
finish stage, and finishes of other loads can go between those of one
split-check load. When the whole load is in, only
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
single-bit error in registers or shared  corrected for the consumer and scrubbed       counter, record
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
limit, a warp held by memory
backpressure not counting as ready
AXI request unaccepted or transaction    none                                          record, interrupt
unanswered for the watchdog limit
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
refuses their issue and their fault records from the kill cycle on, and
also refuses a warp that is initialized into a dead slot in the kill cycle.
The gang manager never grants an ordered-path group of a dead CTA, and the
register file drops its writes. gsc_cta takes a kill request in every phase until the CTA is freed
and holds back the report and the release while one is pending, so a kill
that arrives after the CTA drained still ends in a KILLED report. When a
CTA is freed, decode clears its warps' scoreboard bits and memory waits.

Decode keeps both lookups of a warp in flops. The dead bit is read at the
CTA that the warp will hold in the next cycle, and the kill match compares
that CTA with the kill that gsc_cta will send in the next cycle
(kill_next_o, the pick of its kill arbiter). The kill match covers the cycle
in which the dead bit rises, because gsc_cta sets both at the same edge.
Before, the compare of kill_i against the CTA of every warp led the path
through the issue pick into warp_busy_o, which missed 400 MHz by 276 ps on
the layout estimate (make synth). The collectors keep their CTA's dead bit in
a flop in the same way and compare kill_i themselves. Assertions in
gsc_decode and gsc_collector check both flops against the same-cycle lookup,
so issue timing is unchanged.

When a warp halts on a fault, decode clears its memory wait and the pending
bit of its last memory instruction. With precise mode off, the faulting load
need not be that last one, and its own bit then stays set until the CTA is
freed. Decode therefore leaves the scoreboard of a halted warp out of its
busy output, so STATUS.quiesced and the idle bit can rise while the CTA runs
on or waits under quiesce. Whatever the halted warp still has in flight shows
in the collectors', pipes', write queues' and LSU's busy outputs.

The core's idle bit (bit 2 of STATUS) is low while any of these shows work:
the LSU, fetch, the collectors, decode's busy flags, the slot presence of
the collectors, pipes and write queues, and the table events. Decode's flags
show the scoreboard and the memory waits a cycle after they change, so
gsc_core asks for that AND in two consecutive cycles before it raises the
idle bit. RAS then asks for the idle bit in two consecutive cycles before
it reports quiesced or starts the abort of a local reset. Quiesced therefore
needs three idle cycles in a row, which covers a hand-off (a load result
passing from the LSU to a write queue, say) that no busy output shows for
up to two cycles. gsc_core asserts in every simulation that the idle bit is
never high while an instruction is in flight, that is, while a scheduler's
issue stage or a collector holds one, a warp that has not halted has a
pending write or memory wait, a group is granted or presented on the
ordered path, a pipe or write queue holds a slot, the LSU reports a CTA
busy, or a table event is queued.

Every unit that can find several errors in one cycle has a record output for
each of them, and RAS (gsc_ras_log) keeps a one-record holding register for
every source: gsc_cta, the two fault ports, the gang manager, the LSU, a tag
and a data check for each of the two I-cache lookups, the divergence table of
each slice, the watchdog of each slice, the reads of each register-file bank
of each slice, and the five AXI channels. That makes 41 sources in the full
build, and the two-slice build keeps the same 41 with the absent slices
driving nothing. For example, a ganged branch that reads a correctable row in
one member slice and an uncorrectable row in another gives a TABLE_CORRECTED
and a TABLE_PARITY record in the same cycle, each in its own holding
register, and a slice whose four banks return corrected reads in one cycle
gives four RF_CORRECTED records, all counted in that cycle. The holding
registers add up to more than 4,096 bits, but they stay in flops, because
every one of them can be written in the same cycle.

An event first passes an input register, where it takes its cycle stamp. In
the next cycle its class counter and its IRQ_STATUS bit move, and its record
enters the source's holding register. From there records move into the
16-entry record FIFO at up to two per cycle, at the earliest in the cycle
after they entered. Waiting interrupting records go first and
non-interrupting ones take what is left of the two moves. Within each kind
the sources take turns, starting after the last source of that kind that
moved. An interrupting record moves while an entry is free, and a
non-interrupting record only while more than four are free, so that the
record of a kill or fault always finds room. The free entries are counted
before the pop of the same cycle, which keeps the decision on the count
flops. The first record of a cycle is written at the write pointer and the
second at the entry after it, so every FIFO entry has two writers, each fed
by a one-hot select of the holding registers.

A new record replaces a non-interrupting record that still waits in its
source's register. While an interrupting record waits, a new
non-interrupting record of that source is discarded, and a new interrupting
one is dropped, which moves the dropped count and sets IRQ_STATUS.overflow.
Replaced, discarded and dropped records have all been counted in their
class counters. A record that moves in the cycle a new one arrives leaves
its register to the new one. The dropped count in REC_STATUS is added a
cycle after the drop, to keep its adder off the move decision.

The AXI master (gsc_lsu_axi) keeps the stall counter of each channel that
the interface describes for AXI_STALL records. Each 16-bit counter saturates,
and as in the schedulers the limit is compared one cycle ahead against the
count before its increment, so the compare result is a flop. A reported bit per
channel holds off a second record until the counter clears. The five
channels have their own record outputs, so stalls of several channels in one
cycle each get their record. Note that WREADY held low also leaves the write
unanswered, so it gives a W and a B record.
