# threads=256 regs=32 gang=2 smem=0 ctas=1
# HFMA2, HADD2 and HMUL2 over pairs of 16 words that pack binary16 edge values (zeros, subnormals, extremes, infinities, NaNs, rounding ties) in both halves.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 6
    add r3, r3, r2

    movi r4, 0x80000000
    stg [r3 + 0], r4
    movi r4, 0x3c00bc00
    stg [r3 + 4], r4
    movi r4, 0x000103ff
    stg [r3 + 8], r4
    movi r4, 0x7bff0400
    stg [r3 + 12], r4
    movi r4, 0x7c00fc00
    stg [r3 + 16], r4
    movi r4, 0x7e013800
    stg [r3 + 20], r4
    movi r4, 0x3e003c01
    stg [r3 + 24], r4
    movi r4, 0x5bff8001
    stg [r3 + 28], r4
    movi r4, 0x4000c000
    stg [r3 + 32], r4
    movi r4, 0x0200fe00
    stg [r3 + 36], r4
    movi r4, 0x13ff8400
    stg [r3 + 40], r4
    movi r4, 0x7bfe3bff
    stg [r3 + 44], r4
    movi r4, 0x6800e801
    stg [r3 + 48], r4
    movi r4, 0x04003555
    stg [r3 + 52], r4
    movi r4, 0xfbff7bff
    stg [r3 + 56], r4
    movi r4, 0x0001fc00
    stg [r3 + 60], r4

    and r5, r1, 15
    shl r5, r5, 2
    add r5, r5, r3
    ldg r10, [r5]
    shr r6, r1, 4
    and r6, r6, 15
    shl r6, r6, 2
    add r6, r6, r3
    ldg r11, [r6]
    mullo r7, r1, 5
    add r7, r7, 9
    and r7, r7, 15
    shl r7, r7, 2
    add r7, r7, r3
    ldg r12, [r7]

    hfma2 r13, r10, r11, r12
    hadd2 r14, r10, r11
    hmul2 r15, r10, r11
    hfma2 r16, r10, 0x3c003c00, r11
    hmul2 r17, r10, 0x38003800
    hadd2 r18, r13, r14
    hfma2 r19, r15, r15, r10

    shl r20, r1, 2
    add r20, r20, r2
    stg [r20 + 0x4000], r13
    stg [r20 + 0x4400], r14
    exit
