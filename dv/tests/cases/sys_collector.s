# threads=384 regs=36 gang=1 smem=0 ctas=2 perf=collector
# Independent three-source FMAs whose sources sit in three different banks, for the collector stall share.
    s2r r1, tid
    s2r r2, param
    i2f r3, r1
    fmul r17, r3, 0x3f000000
    fadd r26, r3, 0x40000000
    fmul r18, r3, 0x3f400000
    fadd r27, r3, 0x3e800000
    fmul r19, r3, 0x3fc00000
    fadd r28, r3, 0x3f200000
    fmul r20, r3, 0x40000000
    fadd r29, r3, 0x3f600000
    fmul r21, r3, 0x3e800000
    fadd r30, r3, 0x3fa00000
    fmul r22, r3, 0x3f200000
    fadd r31, r3, 0x3f000000
    fmul r23, r3, 0x3f600000
    fadd r32, r3, 0x3f400000
    fmul r24, r3, 0x3fa00000
    fadd r33, r3, 0x3fc00000
    movi r4, 40
loop:
    ffma r8, r17, r26, r8
    ffma r9, r18, r27, r9
    ffma r10, r19, r28, r10
    ffma r11, r20, r29, r11
    ffma r12, r21, r30, r12
    ffma r13, r22, r31, r13
    ffma r14, r23, r32, r14
    ffma r15, r24, r33, r15
    ffma r8, r17, r26, r8
    ffma r9, r18, r27, r9
    ffma r10, r19, r28, r10
    ffma r11, r20, r29, r11
    ffma r12, r21, r30, r12
    ffma r13, r22, r31, r13
    ffma r14, r23, r32, r14
    ffma r15, r24, r33, r15
    sub r4, r4, 1
    bra.nz r4, loop, done
done:
    shl r5, r1, 2
    add r5, r5, r2
    stg [r5 + 0x0], r8
    stg [r5 + 0x800], r9
    stg [r5 + 0x1000], r10
    stg [r5 + 0x1800], r11
    stg [r5 + 0x2000], r12
    stg [r5 + 0x2800], r13
    stg [r5 + 0x3000], r14
    stg [r5 + 0x3800], r15
    exit
