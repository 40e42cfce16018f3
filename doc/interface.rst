Interface
=========

Greta-SC has one clock, one asynchronous active-low reset, a valid-ready
launch port and completion port towards the chip's work distributor, an AXI4
master towards the L2, an APB3 slave for its registers and one level
interrupt. Everything that verification needs to know at these ports is given
here. The instruction set is in the instruction-set document, and the
internal units in the microarchitecture document.

Ports
-----

========================= ===== =============== ==============================================
Port                      Dir   Type            Function
========================= ===== =============== ==============================================
clk                       in    logic           core clock, 400 MHz
rst_ni                    in    logic           asynchronous reset of the whole core, RAS included
cta_valid_i               in    logic           a CTA descriptor is offered
cta_ready_o               out   logic           the descriptor is taken when both are high
cta_desc_i                in    cta_desc_t      CTA descriptor
done_valid_o              out   logic           a completion report is offered
done_ready_i              in    logic           the report is taken when both are high
done_o                    out   done_t          completion report
axi_req_o                 out   axi_req_t       AXI4 master request channels (AW, W, AR, B and R ready)
axi_rsp_i                 in    axi_rsp_t       AXI4 master response channels
apb_req_i                 in    apb_req_t       APB3 request (paddr, psel, penable, pwrite, pwdata)
apb_rsp_o                 out   apb_rsp_t       APB3 response (prdata, pready, pslverr)
irq_o                     out   logic           level interrupt
========================= ===== =============== ==============================================

gsc_core takes the configuration struct ``Cfg`` (``GscFullCfg`` by default,
``GscReducedCfg`` for the two-slice build) and the four bus structs as type
parameters (``axi_req_t``, ``axi_rsp_t``, ``apb_req_t``, ``apb_rsp_t``). The
default struct types in gsc_pkg define the field order. A system that uses
its own structs must keep the field names.

Launch
------

The work distributor offers one descriptor at a time. cta_ready_o depends
only on the core's staging register, on reset and on quiesce, never on
cta_valid_i.

=============== ====== ===========================================================
Field           Bits   Meaning
=============== ====== ===========================================================
entry_pc        32     PC of the kernel's first instruction, 8-byte aligned
cta_id          32     returned in the completion report and by S2R ctaid
threads         11     1 to 1,024
regs            7      registers per thread, 1 to 64
smem_bytes      17     shared memory, 0 to 65,536 bytes, rounded up to 1 KB
gang_size       3      1, 2 or 4 narrow warps per gang
param_addr      32     returned by S2R param
invalidate      1      clear the I-cache and the L1 before the CTA's first fetch
=============== ====== ===========================================================

Narrow warp k of a CTA holds threads 8k to 8k + 7, and gang g holds narrow
warps gG to gG + G - 1 for a gang size G. A CTA's warps are placed whole or
not at all, so a descriptor that fits only later waits in the staging
register. A descriptor that could not fit even in an empty core is completed
with status LAUNCH_ERROR, an error record and the interrupt, and its report
is offered three cycles after its acceptance when no other report waits. This
applies to 0 or more than 1,024 threads, 0 or more than 64 registers, more
shared memory than the core has, a gang size other than 1, 2 or 4 or larger
than the number of slices, and more narrow warps than the placement rule can
place (for example 1,024 threads at 40 registers need 128 warps, but only 100
fit in four slices).

Set invalidate for the first CTA of a kernel whose code or input data another
agent (a codec, another core or the host) has written since the core last
read them. The caches are cleared before the CTA's first fetch, and fills
still in flight are neither installed nor merged into.

Completion
----------

Every accepted CTA gets exactly one completion report, unless rst_ni is
asserted first. The report is sent only when all of the CTA's threads have
exited, halted or been killed and none of its loads, stores, register writes
or AXI transactions remain.

================ =======================================================================
Status           Meaning
================ =======================================================================
OK (0)           every thread exited
FAULT (1)        one or more warps halted on a precise fault, the rest ran to their exit
KILLED (2)       the CTA was killed (uncorrectable error, table parity, stuck barrier)
LAUNCH_ERROR (3) the descriptor could never fit, nothing ran
ABORTED (4)      a local reset removed the CTA
================ =======================================================================

``first_error`` holds the first error record of the CTA (all zero with OK).

Error record
------------

The same record is kept in the RAS record FIFO and in ``first_error``.

========== ===== ==================================================================
Field      Bits  Meaning
========== ===== ==================================================================
cls        5     error class (table below)
warp       7     {slice, slot} of a narrow warp
cta        4     CTA slot
lane       5     lane, numbered within the issuing group
syndrome   7     SECDED syndrome, parity position or launch reasons
resp       2     AXI response
pc         32    PC of the instruction
addr       32    memory address, RAM location or AXI address
========== ===== ==================================================================

===== ======================= ===========================================
Class Name                    Raised by
===== ======================= ===========================================
1     RF_CORRECTED            single-bit error in the register file
2     RF_UNCORRECTED          double-bit error in a consumed lane
3     SMEM_CORRECTED          single-bit error in shared memory
4     SMEM_UNCORRECTED        double-bit error in shared memory (consumed
                              lane)
5     ICACHE_PARITY           I-cache tag or instruction parity
6     L1_PARITY               L1 tag or data parity
7     TABLE_PARITY            gang table parity, or a double-bit error in a
                              split and merge table row
8     AXI_READ                SLVERR or DECERR on a data read
9     AXI_WRITE               SLVERR or DECERR on a write
10    AXI_FILL                SLVERR or DECERR on an instruction fill
11    MISALIGNED              address not 4-byte aligned
12    SMEM_RANGE              shared address outside the CTA's allocation
13    INVALID_OP              invalid instruction encoding
14    WATCHDOG                ready warp unissued for the watchdog limit
                              (a warp held only because the LSU takes no
                              work is not ready)
15    BARRIER                 barrier that cannot complete
16    LAUNCH                  descriptor that can never fit
17    RF_UNCONSUMED           double-bit error in a lane not consumed
18    TABLE_CORRECTED         single-bit error in a split and merge table
                              row, corrected
19    RET_CORRECTED           single-bit error in a load return buffer
20    RET_UNCORRECTED         double-bit error in a load return buffer
                              (consumed lane)
21    AXI_STALL               AXI request waiting for its handshake, or
                              transaction unanswered, for the watchdog limit
22    LINE_CORRECTED          single-bit error in an L1 line buffer
23    LINE_UNCORRECTED        double-bit error in an L1 line buffer
24    TARGET_CORRECTED        single-bit error in an MSHR target row
25    TARGET_UNCORRECTED      double-bit error in an MSHR target row
26    WDATA_CORRECTED         single-bit error in a store's write data
27    WDATA_UNCORRECTED       double-bit error in a store's write data
===== ======================= ===========================================

Most records are raised by one instruction, and they name it by its issuing
group. For a lone warp, or a gang member that issues on its own, warp is that
narrow warp and lane is the lane (0 to 7). For a joined gang, warp is the
gang's member 0 (the member in the lowest slice, whether or not it still has
live threads) and lane is 8m + l for lane l of member m. Thread 8k + l of the
CTA is lane l of its narrow warp k, so warp and lane always name exactly one
thread. The cta field is the CTA slot of that warp. A field that the table
below does not give is 0.

.. list-table::
   :header-rows: 1
   :widths: 16 14 12 14 12 12 20

   * - Classes
     - warp
     - lane
     - syndrome
     - resp
     - pc
     - addr
   * - RF_CORRECTED, RF_UNCORRECTED, RF_UNCONSUMED
     - issuing group of the instruction that read the row
     - the word's lane
     - of the word
     - 0
     - that instruction
     - bank × 256 + row, the bank (0 to 3) and RAM row in the slice of the
       word's member
   * - SMEM_CORRECTED, SMEM_UNCORRECTED
     - issuing group of the load
     - lowest lane that read the word
     - of the word
     - 0
     - the load
     - that lane's shared address
   * - RET_CORRECTED, RET_UNCORRECTED
     - issuing group of the load
     - the word's lane
     - of the word
     - 0
     - the load
     - instruction slot (0 to 31)
   * - ICACHE_PARITY
     - the group whose fetch found it
     - 0
     - 0 for the tag, 1 + n for instruction n of the line
     - 0
     - the fetched PC
     - the line's address
   * - L1_PARITY
     - issuing group of the load or store whose lookup found it
     - lowest lane in the line
     - 0 for the tag, 1 + n for word n of the line
     - 0
     - that load or store
     - the line's address
   * - TABLE_PARITY, TABLE_CORRECTED (split and merge table)
     - the narrow warp of the row
     - 0
     - of the word
     - 0
     - the branch, barrier or exit whose event read the row
     - word × 256 + row, the word of the row (0 to 24) and the row (the
       warp's slot)
   * - TABLE_PARITY (gang table)
     - the gang's member 0
     - 0
     - 0
     - 0
     - 0
     - pair × 32 + slot of the entry, where a gang of four uses pair 0
   * - AXI_READ, AXI_WRITE
     - issuing group
     - lowest lane of the access in a failed line
     - 0
     - the response
     - the instruction
     - that lane's address
   * - AXI_FILL, INVALID_OP
     - issuing group
     - lowest active lane
     - 0
     - the response (AXI_FILL), 0 (INVALID_OP)
     - the instruction that could not be fetched or decoded
     - the same PC
   * - MISALIGNED, SMEM_RANGE
     - issuing group
     - lowest lane whose address fails either check, with MISALIGNED when
       that lane is misaligned and SMEM_RANGE otherwise
     - 0
     - 0
     - the instruction
     - that lane's address (global, or shared)
   * - WATCHDOG
     - the waiting group
     - 0
     - 0
     - 0
     - its head instruction
     - 0
   * - BARRIER
     - narrow warp of the lowest waiting thread
     - that thread's lane (0 to 7)
     - 0
     - 0
     - the barrier it waits at
     - 0
   * - LAUNCH
     - 0 (cta is 0 as well)
     - 0
     - launch reasons
     - 0
     - entry_pc of the descriptor
     - cta_id of the descriptor
   * - AXI_STALL
     - 0 (cta is 0 as well)
     - the channel (0 AR, 1 AW, 2 W, 3 R, 4 B)
     - 0
     - 0
     - 0
     - AxADDR of the waiting request (AR, AW), AWADDR of the burst whose data
       waits (W), 0 (R, B)
   * - LINE_CORRECTED, LINE_UNCORRECTED
     - 0 (cta is 0 as well)
     - 0
     - of the word
     - 0
     - 0
     - byte address of the word (the fill's line address + 4 × word)
   * - TARGET_CORRECTED, TARGET_UNCORRECTED
     - 0 (cta is the target's CTA slot)
     - 0
     - of the word
     - 0
     - 0
     - word × 256 + row, where row is MSHR × 4 + target (0 to 255)
   * - WDATA_CORRECTED, WDATA_UNCORRECTED
     - issuing group of the store
     - 0
     - of the word
     - 0
     - the store
     - word × 64 + row, where row is the write's entry (0 to 63)

A shared address is the byte address the lane computed, which lies inside
the CTA's allocation (0x10c for the word at byte 0x10c of the CTA's shared
memory, wherever the allocation sits in the core). We report it rather than
the RAM row because it is what the kernel used. For the register file we
report the RAM location, because that is what shows a weak cell when errors
repeat, and the register follows from the warp's placement. Row 1 of bank 1,
for example, reads 0x101.

The response in an AXI_FILL record is the last beat's response when that is
an error, and otherwise the first error among the beats of the line. A line
whose beats return SLVERR on beat 0 and DECERR on beat 2 therefore reports
SLVERR, and one with SLVERR on beat 1 and DECERR on beat 3 reports DECERR.

Every SECDED word in the core is a (39,32) Hsiao code. A codeword holds its
32 data bits in bits 0 to 31 and its seven check bits in bits 32 to 38, and a
RAM row of several codewords holds codeword w in bits 39w to 39w + 38. Check
bit j is the XOR of the data bits whose column has bit j set. The column of
data bit i is the i-th seven-bit value of weight three in ascending order, so
data bit 0 has column 0x07, bit 1 0x0b, bit 2 0x0d, bit 3 0x0e, bit 4 0x13
and bit 31 0x62. The syndrome of a word is its stored check bits XOR the
check bits computed again from its stored data. A flip of check bit j
therefore gives 1 << j, and a flip of data bit i gives the column of bit i.
Two flips give the XOR of their columns, which is non-zero and differs from
every column. The launch
reasons are the bits 0 threads, 1 regs, 2 gang_size, 3 smem_bytes and 4
placement, and several can be set. Bit 4 means that the placement rule cannot
place the CTA's warps in an empty core. It is judged only when threads and
regs are in range, and with lone warps when gang_size is invalid.

When one read finds errors in several lanes, the record names the lowest
lane of its class. RF_UNCORRECTED and SMEM_UNCORRECTED name a consumed lane,
RF_UNCONSUMED a lane that the instruction does not consume.

A BARRIER record names the first waiting thread of the CTA. For example, if
threads 13 and 14 (narrow warp 1) and 20 to 23 (narrow warp 2) wait, the
record names lane 5 of narrow warp 1. A split-check load that fails per
member in precise mode (see AXI4 master) names the narrow warp of its lowest
failed lane and that lane (0 to 7), because only that member halts.

SMEM_UNCORRECTED and RET_UNCORRECTED kill the CTA of the consuming
instruction, whose destination register is not written.

The L1's line buffers, the MSHR target rows and the stores' write data are
SECDED-protected like the register file. A line buffer holds each 32-byte
beat of a fill as eight codewords, word w of the line in codeword w mod 8 of
beat w / 8. A target row holds the target's lane mask in codeword 0 and the
lanes' word offsets (five bits per lane, lane 0 lowest) in codewords 1 to 5.
The target's CTA slot, instruction slot and member slices are kept in flops
beside the row, so a target whose row fails its check still retires its
piece. A write
entry holds 36 codewords: codeword w (0 to 31) holds bytes 4w to 4w + 3 of
the 128-byte piece, and codeword 32 + k holds the strobes of bytes 32k to
32k + 31, strobe of byte 32k + b in data bit b. A single-bit error is
corrected where the word is read and gives a record of the CORRECTED class.
A double-bit error has these outcomes.

================== ==========================================================
Class              Outcome
================== ==========================================================
LINE_UNCORRECTED   the fill is neither installed nor returned to any target,
                   and its MSHR reads the line again; no interrupt, and it
                   counts with L1_PARITY. A fill with an error response is
                   not checked, because only the response reaches its
                   targets
TARGET_UNCORRECTED the target's CTA is killed (interrupt) and that target
                   writes nothing; the other targets of the MSHR are served
                   as usual. If the CTA is already dead, nothing is recorded
WDATA_UNCORRECTED  the piece's whole write data is read and checked before
                   its AW is sent, so the piece never reaches the L2; it is
                   retired as if answered and the store's CTA is killed
                   (interrupt)
================== ==========================================================

One read of a line buffer, target row or write entry gives at most one
record. It names the lowest word with an uncorrectable error if there is one,
and otherwise the lowest word with a correctable error.

The AXI master keeps one stall counter per channel. For AR, AW and W it
counts the cycles in which the master holds VALID while READY is low. For R
it counts the cycles in which at least one read (data or fill) is outstanding
and no R beat arrives, and for B the cycles in which at least one write is
outstanding and no B response arrives. A write is outstanding from its AW
handshake, so W data held back after its AW has gone runs the B counter too,
and a long W stall gives a B record beside the W record. A counter clears on
a handshake of its channel and whenever its channel has nothing waiting or
outstanding. When a counter reaches the WATCHDOG limit, one AXI_STALL record
is written and IRQ_STATUS.watchdog is set. The counter then holds until it
clears, so one stall episode gives exactly one record per channel. No CTA is
killed or halted by it.

============ ===============================================================
Field        AXI_STALL record
============ ===============================================================
lane         channel: 0 AR, 1 AW, 2 W, 3 R, 4 B
addr         AxADDR of the waiting request (AR, AW), AWADDR of the burst
             whose data waits (W), 0 (R, B)
warp, cta,   0
syndrome,
resp, pc
============ ===============================================================

Scrubbing
---------

Every single-bit error that a read corrects in the register file or in
shared memory is also written back corrected into its RAM (scrubbed), and no
scrub is ever dropped. A read gives one record (and one count in its class),
of the first of these classes that it finds: a double-bit error in a lane it
consumes (RF_UNCORRECTED, SMEM_UNCORRECTED), a corrected lane (RF_CORRECTED,
SMEM_CORRECTED), a double-bit error in a lane it does not consume
(RF_UNCONSUMED). Its corrected lanes are scrubbed whatever the record. For
example, a read of r3 with a single-bit error in lane 1 and a consumed
double-bit error in lane 6 gives one RF_UNCORRECTED record, moves only the
RF uncorrected counter, and still scrubs lane 1. The scrub itself gives no
record and moves no counter. A scrub reads the word again and rewrites only
codewords that still show a single-bit error, so a word written since the
read keeps its new value, and a word that has taken a second flip since keeps
its double-bit error for the next read to report. A register row cleared for
a new CTA since the read is not written either, so it still reads zero. No
RAM is swept for errors that no read has found.

A register-file bank queues up to four scrubs. When a read is corrected while
its bank's queue cannot take the scrub, the instruction's collector keeps the
corrected operand and holds the instruction, neither dispatching it nor
sending it on the ordered path, until the scrub is queued. It never reads
the register again, so the instruction gets the value it read
even if a later instruction writes the register meanwhile. Shared memory
scrubs the words that a load corrected before the load writes back, and it
takes no other access until then.

The waits are bounded as follows. A cycle count starts in the cycle named
and ends in the cycle given.

.. list-table::
   :header-rows: 1
   :widths: 30 14 56

   * - Wait
     - Bound
     - Reason
   * - Register file, from the bank's read command of a corrected read to
       the scrub command of that row, when the scrub was queued at once
     - 83 cycles
     - The read returns two cycles after its command and queues the scrub.
       A queue holds at most four scrubs. A queue's head is granted at most
       20 cycles after it became the head (16 to age, then at most a partial
       write with its lock cycle and an aged read), and the command follows
       the grant by a cycle: 2 + 4 × 20 + 1.
   * - Register file, from the read command of a corrected read to the
       first cycle in which its collector may dispatch, when the scrub was
       held
     - 484 cycles
     - At most 23 other held scrubs of the bank enter the queue first (three
       sources in each of eight collectors, oldest collector first). Each
       enters in the cycle after a scrub leaves the queue, and one leaves at
       least once in 20 cycles while the queue is not empty. The collector's
       own scrub enters at most 24 × 20 + 1 cycles after the read returned,
       and the collector is free a cycle later: 2 + 481 + 1.
   * - Register file, from the read command of a corrected read to the
       scrub command of that row, when the scrub was held
     - 564 cycles
     - The held scrub enters the queue within 483 cycles of the read command
       and is then granted within 80 cycles, as above, with one cycle to
       the command.
   * - Register file, from a scrub command to the rewrite of the row
     - 2 cycles
     - The bank reads the row, checks it and writes it back as one locked
       sequence. A row with no codeword left to correct is not written.
   * - Shared memory, from a load's last access pass to the rewrite of the
       last word it corrected
     - 65 cycles
     - The load scrubs in passes of two cycles, one row per bank in each,
       starting two cycles after its last access pass. It needs no more
       passes than it had access passes, so at most 32: 1 + 2 × 32.

A fault-free run never holds a collector or runs a scrub. Scrubs and held
collectors are otherwise visible only in timing:

* A held collector is busy, so a slice whose collectors are all busy counts
  collector stalls (PERF_STALLS) while some of them are held.
* A load with corrected words writes back up to 64 cycles later than it
  would have without them.
* The core's idle bit and STATUS.quiesced rise only after every scrub has
  been written, and the completion report of a killed CTA waits until its
  held collectors have queued their scrubs.
* Once the core is idle, every word that a read found with a single-bit
  error holds a clean codeword, unless it has been written or freed since or
  has taken another flip.

A local reset quiesces the core first, and quiesce waits for every scrub, so
no scrub is lost to it. rst_ni drops queued and held scrubs together with
everything else, and every register row and shared-memory granule is
cleared again before a CTA uses it.

AXI4 master
-----------

The master uses 256-bit data, 32-bit addresses and 7-bit IDs. Every burst is
one 128-byte line: INCR, AxSIZE 5 (32 bytes), AxLEN 3, aligned to 128 bytes.
AxLOCK, AxCACHE, AxPROT and AxQOS are zero.

============ ========== ================================================================
Use          IDs        Rules
============ ========== ================================================================
data reads   0 to 63    one per MSHR, up to 64 outstanding, may return in any order
fills        64 to 67   instruction-cache line fills, up to 4 outstanding
writes       0 (AW)     one 128-byte piece with byte strobes, up to 32 outstanding,
                        completed in order
============ ========== ================================================================

Read beats of different IDs may be interleaved by the L2. The master holds
RREADY and BREADY high except while the core is in local reset, when no
transaction is outstanding. A response other than OKAY on any beat of a read
marks the whole line as failed. SLVERR and DECERR are handled alike:

* a data read fails the load's pieces in that line, and the issuing warps
  halt at the load with a FAULT record (class AXI_READ),
* a write fails the store, and the issuing warps halt at the store (class
  AXI_WRITE); the store's other pieces have already been sent,
* a fill fails every warp that waits for the line, each halting at the first
  instruction it could not fetch (class AXI_FILL).

The record of a failed load or store names the lowest lane of the access
that lies in a failed line, with that lane's address, whatever the order in
which the lines return.

A failed fill is recorded only when a warp fetches the line, so a fill
answered with an error under quiesce gives its AXI_FILL record after resume,
and a local reset before resume discards the line with no record, count or
interrupt.

A split-check load is a global load of a joined gang, with lanes in at least
two members, in a CTA with CTRL.loadsplit_en set. In precise mode it fails
per member. Only the members with a lane in a failed line halt at the load,
and every other member's destination is written and that member goes on.
Its AXI_READ record then names the narrow warp of the lowest failed lane in
warp and that lane (0 to 7) in lane. For example, if a gang of four in slot 5
has members 1 and 3 in failed lines, the narrow warps {1, 5} and {3, 5} halt,
and when the failed line of member 1 holds its lane 0, the record names warp
{1, 5} and lane 0. With precise mode off, a split-check load fails like any
other load, and the whole issuing group halts.

In precise mode (CTRL.precise, set at reset) a warp issues nothing after a
global load or store until the access has completed without error, so the
registers of a halted warp hold exactly the effects of the instructions
before the faulting one. With the bit clear the record is the same, but later
independent instructions of the warp may have completed.

APB3 registers
--------------

Registers are 32 bits wide at word addresses, and a read returns the
register's value in the cycle of its setup phase. An access to an unmapped or
unaligned address, or a write to a read-only register, completes with PSLVERR
and has no effect. The header include/gsc_regs.h gives
the same map to software.

.. include:: registers.rst

Clock and reset
---------------

Everything runs on clk. The core has two resets, rst_ni at the port and the
local reset that RAS runs on request (CTRL.local_reset). Both reach the logic
through reset synchronizers, so they assert asynchronously and deassert two
clock edges after their source rises. RAS has a synchronizer of its own and
is reset by rst_ni only. The rest of the core (we call it the core logic
below) is reset by either. RAM contents are never reset. Every RAM word is
either written before it is read (registers and shared memory are cleared on
allocation) or guarded by a valid bit in flops (I-cache and L1).

The table below gives what each reset does when it is applied alone.

===================== ========================================= ==========================================
Item                  rst_ni                                    local reset
===================== ========================================= ==========================================
RAS registers         reset values (CTRL policy bits set,       kept
(CTRL, IRQ, watchdog, quiesce clear, IRQ_STATUS, IRQ_ENABLE,
records, counters)    record FIFO and counters zero, WATCHDOG
                      4,096)
irq_o                 low                                       kept, follows IRQ_STATUS and IRQ_ENABLE
resident CTAs         dropped without a report                  ABORTED report each, then dropped
staged descriptor     dropped without a report                  ABORTED report
I-cache and L1        all lines invalid                         all lines invalid
AXI transactions      none survive, the L2 is reset with rst_ni none outstanding, quiesce drains them first
cta_ready_o           low                                       low
done_valid_o          low                                       low after the last ABORTED report
AXI valids            low                                       low
RREADY, BREADY        low                                       low
APB                   PREADY low, no access takes effect        answers with no wait states
===================== ========================================= ==========================================

No port accepts a transfer while the logic behind it is in reset. The launch
port, the completion port and the AXI master belong to the core logic, so
cta_ready_o, done_valid_o, every AXI valid, RREADY and BREADY are low while
the core logic is in reset and in the first cycle after its reset ends. APB
belongs to RAS, so PREADY stays low while RAS is in reset.

In the cycle counts below, cycle 1 is the first cycle in which rst_ni is
high, and the synchronized resets end at the end of cycle 2.

* A CTA offered from cycle 1 to cycle 3 is held with cta_ready_o low and is
  accepted in cycle 4 at the earliest. It then runs normally.
* An APB transfer whose setup phase falls in cycle 1 or 2 is held with
  PREADY low and completes in cycle 4, with the register's reset value for a
  read and the written value taking effect for a write. From a setup phase
  in cycle 3 on, transfers have no wait states.

A local reset first quiesces the core. CTA acceptance, fetch and issue stop,
so no new instruction reaches the LSU and no new fill starts, while every
instruction in flight finishes and every AXI transaction it needs is sent and
answered. The gates decide what has started. An instruction that issued before
quiesce rose is sent and answered whenever it reaches the LSU, and so is a
fill whose slot fetch allocated before then. A miss whose lookup ends after
quiesce rose starts no fill, and its warp looks up again after resume. RAS
then has gsc_cta send an ABORTED report for every resident or staged CTA,
without waiting for their threads, holds the core logic in reset for 16 cycles
and releases it. The L2 therefore never sees an orphan transaction.
CTRL.local_reset reads 1 from the write that starts the sequence until two
cycles after the core logic leaves reset. CTA acceptance reopens in the cycle
after the first cycle in which CTRL.local_reset is 0, which is the access
phase of the first read that returns 0. A CTA offered in the first cycle after
the core reset ends is therefore held and accepted later. APB works throughout
with no wait states. Quiesce alone (CTRL.quiesce) closes the same gates and
reports STATUS.quiesced once nothing is outstanding. Clearing it resumes with
no state lost.

Requests that meet
------------------

============================================ ========================================================
Case                                         Outcome
============================================ ========================================================
one thread stores, then loads one address    the load returns the store's value
one thread stores, loads, stores one address the load returns the first store's value
several active lanes of one store to one     the lane with the highest group index wins
word
threads of different warps write one word    the order is free; a barrier between them orders them
without a barrier
a load and another warp's store to one word  the load returns the old or the new value
without a barrier
CTRL policy bits written while CTAs run      CTAs dispatched after the write use the new bits
a kill and the normal completion of one CTA  the CTA reports KILLED if the kill came before its
                                             report was offered, otherwise the kill is ignored
an interrupting record arrives with the FIFO it is dropped and the overflow count moves
full
a non-interrupting record with four or fewer only its counter moves, so a kill or fault record
free FIFO entries                            always finds room
consumed double-bit errors of one CTA, read  every read gives its record, and first_error takes the
                                             one of the lowest slice, then of the lowest bank
in several register-file banks in one cycle
a corrected register read and a later        the reading instruction gets the corrected old value,
instruction's write of that register         the register ends with the written value, and the
                                             scrub never overwrites it
a register scrub and a partial write of one  the order is free, and the row ends with the written
row                                          lanes, its other single-bit lanes corrected and its
                                             double-bit lanes left raw
a queued register scrub and the placement of the new CTA's registers read zero until it writes
a new CTA on the scrubbed row                them, and the scrub never writes the row
a corrected shared load and a later store to the load gets the corrected old value, and the scrub
the word                                     is done before the store reaches the word
CTRL.quiesce written during a local reset,   the gates stay closed while CTRL.local_reset reads 1
or left at 1 through it                      and then follow CTRL.quiesce, so a 1 left in it keeps
                                             CTA acceptance, fetch and issue closed after the
                                             reset, and STATUS.quiesced reads 1 once the core is
                                             idle
============================================ ========================================================
