# threads=256 regs=24 gang=2 smem=32768 ctas=2
# Shared and global producer and consumer across barriers, with every lane of a warp in one shared-memory bank.
    s2r r1, tid
    s2r r2, param
    s2r r3, ctaid
    shl r4, r1, 7
    shl r5, r1, 2
    add r5, r5, r2
    mullo r6, r1, 0x9e3779b1
    add r6, r6, r3
    sts [r4], r6
    stg [r5], r6
    bar

    # read the next warp's words
    add r7, r1, 8
    and r7, r7, 255
    shl r8, r7, 7
    lds r9, [r8]
    shl r10, r7, 2
    add r10, r10, r2
    ldg r11, [r10]
    xor r12, r9, r11
    add r13, r9, r11
    bar

    # overwrite once every reader is past the barrier
    sts [r4], r13
    stg [r5 + 0x400], r13
    bar
    add r14, r1, 24
    and r14, r14, 255
    shl r15, r14, 7
    lds r16, [r15]
    shl r17, r14, 2
    add r17, r17, r2
    ldg r18, [r17 + 0x400]
    sub r19, r16, r18
    stg [r5 + 0x800], r12
    stg [r5 + 0xc00], r13
    stg [r5 + 0x1000], r16
    stg [r5 + 0x1400], r19
    exit
