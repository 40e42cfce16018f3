=========== ============ ====== ========== ==================================================
Offset      Name         Access Reset      Fields
=========== ============ ====== ========== ==================================================
0x000       ID           RO     0x47534301 identification
0x004       CONFIG       RO     build      [31:16] warp slots per slice, [15:0] slices
0x008       CTRL         RW     0x7        0 merge_en, 1 loadsplit_en, 2 precise, 4 quiesce,
                                           5 local_reset (write 1 starts, reads 1 while busy)
0x00c       STATUS       RO     0          0 quiesced, 1 local reset busy, 2 core idle,
                                           [20:16] resident CTAs
0x010       IRQ_STATUS   W1C    0          0 kill, 1 fault, 2 watchdog, 3 barrier, 4 launch,
                                           5 overflow (a new event wins over a clear)
0x014       IRQ_ENABLE   RW     0          bits as IRQ_STATUS, irq_o = OR(status AND enable)
                                           in a register, so it follows both a cycle later
0x018       WATCHDOG     RW     4096       [15:0] limit in cycles of the warp watchdog and
                                           the AXI stall counters, 0 turns both off
0x020-0x03c ERR_COUNT0-7 RO     0          events by class: RF corrected, RF uncorrected,
                                           shared corrected, shared uncorrected, I-cache
                                           parity, L1 parity, AXI, other (wrap around);
                                           RET, LINE, TARGET and WDATA classes count as
                                           shared, except LINE_UNCORRECTED, which counts
                                           as L1 parity, and AXI_STALL counts as AXI
0x040       REC_STATUS   RO     0          [4:0] records held, [31:16] records dropped
0x044       REC_WORD0    RO     0          head record [29:25] class, [24:18] warp,
                                           [17:14] CTA, [13:9] lane, [8:2] syndrome, [1:0] resp
0x048       REC_WORD1    RO     0          PC
0x04c       REC_WORD2    RO     0          address, or RAM row
0x050       REC_WORD3    RO     0          [31] raised the interrupt, [15:0] cycle stamp,
                                           the low 16 bits of a count of clock cycles
                                           since RAS left reset, taken as the record
                                           enters its holding register
0x054       REC_POP      WO     0          any write removes the head record
0x080-0x0a4 PERF_*       RO     0          64-bit cycles, slice issues (one per member
                                           slice of an issue), active lane issues,
                                           joined-gang issues (one per instruction),
                                           collector stalls; low word at 0x080 + 8n, high
                                           word at 0x084 + 8n
0x0a8-0x0ac PERF_LSPLITS RO     0          64-bit load splits of joined gangs
0x0b0       PERF_CTRL    WO     0          bit 0 written as 1 clears the eight counters
0x0b8-0x0bc PERF_HOLDS   RO     0          64-bit ordered-path holds
0x0c0-0x0c4 PERF_MEMSTLS RO     0          64-bit memory stalls
=========== ============ ====== ========== ==================================================

Every access completes without a wait state, and unlisted bits read as zero.
The slice counters add one per slice and cycle. A collector stall
(PERF_STALLS) is a slice-cycle in which the slice issued nothing while a free
collector would have let an eligible head issue: no collector was free, the
issue stage waited for a collector of another member slice, or the only
eligible heads were held by the slice's share of collectors for LSU-path
instructions. A held cycle in which every held head was a load or store,
held by a full share while the LSU input had groups waiting, counts as a
memory stall (PERF_MEMSTALLS) instead, because only the LSU kept it back. A
gang's instruction that waits for a collector, or a gang's head held by a
full share, counts in every member slice. An ordered-path hold (PERF_HOLDS)
is a slice-cycle in which the slice issued while one of its eligible heads
was held by the share. A slice-cycle counts in at most one of the three, and
the Microarchitecture document (Pipeline, Issue performance events) gives
the exact conditions. The collector-stall figure of a run is PERF_STALLS
divided by PERF_ISSUES, both cleared before the first dispatch.
PERF_LSPLITS adds one for every load split of a joined gang.
A read of the low word of a performance counter latches its high word, which
the next read of the high address returns, so software reads a consistent
64-bit value low word first. The record FIFO holds 16 records, and an empty
FIFO reads as zero.

Each error source (one per place that can find an error in a cycle) has a
holding register for one record, and records move from the holding
registers into the FIFO at up to two per cycle. Interrupting records move
first, and within each kind the sources take turns round robin. The class
counters and the IRQ_STATUS bits move in the cycle of the event, not when the
record moves. An interrupting record waits in its holding register until an
entry is free. Corrected and unconsumed errors raise no interrupt, and their
records move only while more than four entries are free, so they never take
the room of a kill or fault record. A new record of a source replaces a
non-interrupting record still waiting in its holding register, and the
replaced record is discarded. A non-interrupting record that arrives while
an interrupting one waits is discarded. An interrupting record that arrives
while another interrupting record of its source waits is dropped, which
moves the dropped count and sets the overflow bit. Discarded and dropped
records still count in their class counters.

A warp counts toward the WATCHDOG limit while it is ready but unissued. A
warp whose head waits only for the LSU to take work (held by a full share
while the LSU input has groups waiting) is not ready, so its count stands
still in those cycles. Cycles under quiesce do not count either. The count
clears on issue, on the initialization of the warp's slot and on local
reset.

================ ===========================================================
IRQ_STATUS bit   Classes that set it
================ ===========================================================
0 kill           RF_UNCORRECTED, SMEM_UNCORRECTED, RET_UNCORRECTED,
                 TABLE_PARITY, TARGET_UNCORRECTED, WDATA_UNCORRECTED
1 fault          AXI_READ, AXI_WRITE, AXI_FILL, MISALIGNED, SMEM_RANGE,
                 INVALID_OP
2 watchdog       WATCHDOG, AXI_STALL
3 barrier        BARRIER
4 launch         LAUNCH
5 overflow       any interrupting record that was dropped
================ ===========================================================
