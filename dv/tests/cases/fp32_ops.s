# threads=256 regs=48 gang=4 smem=0 ctas=1
# Every FP32 op over all pairs of 16 edge operands (zeros, subnormals, extremes, infinities, NaNs, rounding ties), written to and loaded back from memory.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 6
    add r3, r3, r2              # own 64-byte table

    # edge values
    movi r4, 0x00000000
    stg [r3 + 0], r4
    movi r4, 0x80000000
    stg [r3 + 4], r4
    movi r4, 0x3f800000
    stg [r3 + 8], r4
    movi r4, 0xbfc00000
    stg [r3 + 12], r4
    movi r4, 0x00000001
    stg [r3 + 16], r4
    movi r4, 0x807fffff
    stg [r3 + 20], r4
    movi r4, 0x00800000
    stg [r3 + 24], r4
    movi r4, 0x7f7fffff
    stg [r3 + 28], r4
    movi r4, 0x7f800000
    stg [r3 + 32], r4
    movi r4, 0xff800000
    stg [r3 + 36], r4
    movi r4, 0x7fc00001
    stg [r3 + 40], r4
    movi r4, 0xff800001
    stg [r3 + 44], r4
    movi r4, 0x3f800001
    stg [r3 + 48], r4
    movi r4, 0x4f000000
    stg [r3 + 52], r4
    movi r4, 0xcf000001
    stg [r3 + 56], r4
    movi r4, 0x4b800001
    stg [r3 + 60], r4

    # a = table[tid % 16], b = table[tid / 16 % 16], c = table[(7 * tid + 3) % 16]
    and r5, r1, 15
    shl r5, r5, 2
    add r5, r5, r3
    ldg r10, [r5]
    shr r6, r1, 4
    and r6, r6, 15
    shl r6, r6, 2
    add r6, r6, r3
    ldg r11, [r6]
    mullo r7, r1, 7
    add r7, r7, 3
    and r7, r7, 15
    shl r7, r7, 2
    add r7, r7, r3
    ldg r12, [r7]

    ffma r13, r10, r11, r12
    fadd r14, r10, r11
    fmul r15, r10, r11
    fmin r16, r10, r11
    fmax r17, r10, r11
    fseteq r18, r10, r11
    fsetlt r19, r10, r11
    fsetle r20, r10, r11
    f2i r21, r10
    f2u r22, r10
    i2f r23, r10
    u2f r24, r10
    i2f r25, r1
    mullo r26, r1, 0x01000001
    u2f r27, r26
    i2f r28, r26

    # fused rounding: (1 + 2^-23) * (1 - 2^-24) - 1 differs from the unfused result
    movi r29, 0x3f800001
    movi r30, 0x3f7fffff
    movi r31, 0xbf800000
    ffma r32, r29, r30, r31
    fmul r33, r29, r30
    fadd r33, r33, r31
    ffma r34, r10, 0x3f000000, r12
    fadd r35, r10, 0x80000000
    fmul r36, r11, 0x00000003

    # results to memory
    shl r37, r1, 2
    add r37, r37, r2
    stg [r37 + 0x4000], r13
    stg [r37 + 0x4400], r14
    stg [r37 + 0x4800], r15
    exit
