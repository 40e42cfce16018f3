# threads=256 regs=32 gang=4 smem=0 ctas=3 perf=collector
# Three-source FFMA stream for the collector-stall target: every FFMA reads three registers that fall in three different banks and writes the fourth, with eight independent accumulators.
    s2r r1, tid
    i2f r5, r1
    fmul r5, r5, 0x3a800000
    movi r6, 0x3f7fff00
    add r9, r5, 0x00010000
    movi r10, 0x3f800100
    add r13, r5, 0x00020000
    movi r14, 0x3f7ffe00
    movi r27, 32

loop:
    ffma r8, r5, r6, r8
    ffma r11, r9, r10, r11
    ffma r12, r13, r14, r12
    ffma r15, r5, r10, r15
    ffma r16, r9, r14, r16
    ffma r19, r13, r6, r19
    ffma r20, r5, r14, r20
    ffma r23, r9, r6, r23
    ffma r8, r13, r10, r8
    ffma r11, r5, r6, r11
    ffma r12, r9, r10, r12
    ffma r15, r13, r14, r15
    ffma r16, r5, r6, r16
    ffma r19, r9, r10, r19
    ffma r20, r13, r14, r20
    ffma r23, r5, r10, r23
    sub r27, r27, 1
    bra.nz r27, loop, done
done:
    fadd r24, r8, r11
    fadd r24, r24, r12
    fadd r24, r24, r15
    fadd r24, r24, r16
    fadd r24, r24, r19
    fadd r24, r24, r20
    fadd r24, r24, r23
    exit
