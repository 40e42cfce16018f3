Instruction set
===============

Greta-SC executes a 64-bit fixed-length SIMT instruction set. Every thread
owns up to 64 32-bit registers (r0 to r63), and the kernel's register count
decides how many narrow warps fit in a slice (see the occupancy rule in the
microarchitecture). There are no predicate registers. Branches test a general
register, and every conditional branch names the PC where its paths meet
again, so the hardware never has to find the reconvergence point itself.

Instructions are 8 bytes, little-endian, and aligned to 8 bytes. A PC is a
32-bit byte address.

Encoding
--------

====== ======= ===========================================================
Bits   Field   Meaning
====== ======= ===========================================================
63     imm_b   source B is the immediate instead of rb
62:56  opcode  see the opcode table
55:50  rd      destination register
49:44  ra      source A
43:38  rb      source B (branches: bits 43:42 hold the condition)
37:32  rc      source C
31:0   imm     32-bit immediate
====== ======= ===========================================================

A branch splits its immediate into two signed 16-bit instruction counts
relative to the branch itself: bits 31:16 give the target
(``pc + 8 * target_offset``) and bits 15:0 the reconvergence PC
(``pc + 8 * reconv_offset``).

Fields that an instruction does not use are ignored. An encoding is invalid
when its opcode is not in the table, when a branch has condition 3, or when
S2R selects a special register above 3. An invalid instruction is never
issued. The warp halts at it with a precise fault of class ``InvalidOp``.

Opcodes
-------

In the tables, ``a``, ``b`` and ``c`` are the 32-bit values of ra, rb (or
imm when imm_b is set) and rc for one thread. Signed means two's complement.

Integer and byte-SIMD (INT pipe, 3 cycles)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== ======== ==========================================================
Code   Mnemonic Result
====== ======== ==========================================================
0x00   NOP      nothing
0x01   ADD      a + b, modulo 2^32
0x02   SUB      a - b, modulo 2^32
0x03   AND      a & b
0x04   OR       a | b
0x05   XOR      a ^ b
0x06   SHL      a << b[4:0]
0x07   SHR      a >> b[4:0], zero fill
0x08   SRA      a >> b[4:0], sign fill
0x09   MIN      signed minimum
0x0a   MAX      signed maximum
0x0b   MINU     unsigned minimum
0x0c   MAXU     unsigned maximum
0x0d   SETEQ    1 if a == b, else 0
0x0e   SETNE    1 if a != b, else 0
0x0f   SETLT    1 if a < b (signed), else 0
0x10   SETLE    1 if a <= b (signed), else 0
0x11   SETLTU   1 if a < b (unsigned), else 0
0x12   SETLEU   1 if a <= b (unsigned), else 0
0x13   SEL      b if a != 0, else c
0x14   MULLO    low 32 bits of a * b
0x15   MULHI    high 32 bits of the signed 64-bit product
0x16   MULHIU   high 32 bits of the unsigned 64-bit product
0x17   SAD      c + sum over the four bytes of abs(a.byte - b.byte), bytes
                unsigned, modulo 2^32
0x18   AVG      per byte (a.byte + b.byte + 1) >> 1, bytes unsigned
0x19   MOVI     imm
0x1a   S2R      special register number imm: 0 thread index in the CTA,
                1 CTA id, 2 CTA thread count, 3 parameter address
====== ======== ==========================================================

Floating point (FMA pipe, 4 cycles)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

FP32 operations follow IEEE 754 binary32 with round-to-nearest-even,
subnormal inputs and outputs kept (never flushed), and no exception flags.
Every NaN result is the canonical quiet NaN 0x7fc00000. The FP16x2
operations treat each register as two binary16 values (bits 15:0 and 31:16)
and apply the same rules to each half, with canonical NaN 0x7e00.

====== ======== ==========================================================
Code   Mnemonic Result
====== ======== ==========================================================
0x20   FFMA     a * b + c with one rounding
0x21   FADD     a + b
0x22   FMUL     a * b
0x23   FMIN     minimum; a NaN operand yields the other operand, two NaNs
                the canonical NaN, and -0 is below +0
0x24   FMAX     maximum, same NaN and zero rules
0x25   FSETEQ   1 if a == b (ordered), else 0; NaN gives 0
0x26   FSETLT   1 if a < b (ordered), else 0
0x27   FSETLE   1 if a <= b (ordered), else 0
0x28   F2I      a to signed integer, rounded toward zero, saturating,
                NaN gives 0
0x29   F2U      a to unsigned integer, rounded toward zero, saturating,
                negative values and NaN give 0
0x2a   I2F      signed a to FP32, round to nearest even
0x2b   U2F      unsigned a to FP32, round to nearest even
0x30   HFMA2    per half, a * b + c with one rounding
0x31   HADD2    per half, a + b
0x32   HMUL2    per half, a * b
====== ======== ==========================================================

Special functions (SFU, 6 cycles, two lanes)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== ======== ==========================================================
Code   Mnemonic Result
====== ======== ==========================================================
0x40   RCP      approximate 1 / a
0x41   RSQ      approximate 1 / sqrt(a)
0x42   EX2      approximate 2^a
0x43   LG2      approximate log2(a)
====== ======== ==========================================================

The algorithm, its tables and the error bound are given in the SFU section
of the microarchitecture.

Memory and shuffle (ordered path)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

====== ========= =========================================================
Code   Mnemonic  Operation
====== ========= =========================================================
0x50   LDG       rd = global word at a + imm
0x51   STG       global word at a + imm = rb
0x52   LDS       rd = shared word at a + imm
0x53   STS       shared word at a + imm = rb
0x54   SHFL.IDX  rd = a of group lane b
0x55   SHFL.UP   rd = a of group lane i - b
0x56   SHFL.DOWN rd = a of group lane i + b
0x57   SHFL.XOR  rd = a of group lane i ^ b
====== ========= =========================================================

Addresses are byte addresses computed modulo 2^32 and must be 4-byte
aligned. A shared address is an offset into the CTA's own allocation and
must be below the descriptor's shared-memory size. A misaligned or
out-of-range access faults before any of its lanes takes effect.

The shuffle group is the issuing group: a joined gang (16 or 32 lanes) or
one narrow warp (8 lanes). The gangs are those that placement forms, so the
warps left over after the CTA's last full gang shuffle in a gang of two or
alone (three warps in gangs of four give a gang of warps 0 and 1 and a lone
warp 2). Lane ``i`` of the group is lane ``l`` of member
``m`` with ``i = 8m + l``. A computed source lane that lies outside the
group, or is not active in this instruction, returns the reading lane's own
``a``. For SHFL.UP a ``b`` larger than ``i`` is outside the group.

Control
~~~~~~~

====== ======== ==========================================================
Code   Mnemonic Operation
====== ======== ==========================================================
0x60   BRA      branch on condition: 0 always, 1 a != 0, 2 a == 0
0x61   BAR      wait until every live thread of the CTA has arrived
0x62   EXIT     the active threads end
====== ======== ==========================================================

A branch takes, for each active thread, the target when the condition holds
and the next instruction otherwise. When the active threads of a narrow warp
disagree, the warp continues as two splits, and both run until they reach
the branch's reconvergence PC, where they wait for each other and continue
as one (unless merging is disabled by policy, in which case each split runs
to its exit). The reconvergence PC must be the immediate post-dominator of
the branch in the kernel's control-flow graph, so every path from the branch
reaches it or exits. A branch whose target is the next instruction never
splits a narrow warp, but in a joined gang whose active lanes disagree on it
the gang splits as for any divergent branch.

Retirement
----------

An instruction retires for a thread when it issues with that thread's lane
active. Every thread therefore retires each instruction on its own path
exactly once and in program order, whatever the grouping of threads into
splits and gangs. Results never depend on timing, except where threads of
different warps access one memory word without a barrier between them.
