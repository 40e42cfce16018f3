# threads=64 regs=16 gang=2 smem=0 ctas=2
# RCP, RSQ, EX2 and LG2 on 16 edge operands loaded from memory (zeros, subnormals, extremes, infinities, NaN, negatives, powers of two, EX2 limits) and on a sweep derived from tid and ctaid.
    s2r r1, tid
    s2r r2, param
    s2r r3, ctaid
    and r4, r1, 15
    shl r4, r4, 2
    shl r5, r1, 6
    add r5, r5, r2

    movi r6, 0x00000000
    stg [r5 + 0], r6
    movi r6, 0x80000000
    stg [r5 + 4], r6
    movi r6, 0x00000001
    stg [r5 + 8], r6
    movi r6, 0x007fffff
    stg [r5 + 12], r6
    movi r6, 0x7f7fffff
    stg [r5 + 16], r6
    movi r6, 0x7f800000
    stg [r5 + 20], r6
    movi r6, 0xff800000
    stg [r5 + 24], r6
    movi r6, 0x7fc00000
    stg [r5 + 28], r6
    movi r6, 0xc0400000
    stg [r5 + 32], r6
    movi r6, 0x40800000
    stg [r5 + 36], r6
    movi r6, 0x43000000
    stg [r5 + 40], r6
    movi r6, 0xc3150000
    stg [r5 + 44], r6
    movi r6, 0xc3160000
    stg [r5 + 48], r6
    movi r6, 0x3f7fffff
    stg [r5 + 52], r6
    movi r6, 0x3f800001
    stg [r5 + 56], r6
    movi r6, 0x42fe0000
    stg [r5 + 60], r6

    add r4, r4, r5
    ldg r7, [r4]
    rcp r8, r7
    rsq r9, r7
    ex2 r10, r7
    lg2 r11, r7

    # sweep through segments and exponents
    mullo r12, r1, 0x00010400
    shl r13, r3, 27
    add r12, r12, r13
    add r12, r12, 0x20000000
    rcp r13, r12
    rsq r14, r12
    lg2 r15, r12
    sub r12, r12, 0x3c000000
    ex2 r12, r12
    exit
