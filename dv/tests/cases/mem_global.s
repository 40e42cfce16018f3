# threads=64 regs=16 gang=2 smem=0 ctas=2
# Global stores and loads with positive and negative offsets, a permuted gather, same-thread store-load-store to one word, and a barrier before reading another warp's data.
    s2r r1, tid
    s2r r2, param
    s2r r3, ctaid
    shl r4, r1, 2
    add r4, r4, r2              # own word

    # store, reload, overwrite
    mullo r5, r1, 0x01000193
    add r5, r5, r3
    stg [r4 + 0x100], r5
    ldg r6, [r4 + 0x100]
    add r7, r6, 1
    stg [r4 + 0x100], r7
    ldg r8, [r4 + 0x100]

    # negative offset from a base past the array
    add r9, r4, 0x400
    stg [r9 - 4], r1
    ldg r10, [r4 + 0x3fc]

    # gather from other warps after a barrier
    bar
    mullo r11, r1, 37
    and r11, r11, 63
    shl r11, r11, 2
    add r11, r11, r2
    ldg r12, [r11 + 0x100]
    ldg r13, [r11 + 0x3fc]

    # strided store across lines
    shl r14, r1, 7
    add r14, r14, r2
    stg [r14 + 0x2000], r12
    ldg r15, [r14 + 0x2000]
    exit
