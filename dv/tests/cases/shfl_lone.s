# threads=20 regs=24 gang=1 smem=0 ctas=1
# Shuffles in lone narrow warps, the last one only half full: every mode with register and immediate B, sources outside the group or inactive, and a shuffle inside a divergent split.
    s2r r1, tid
    mullo r2, r1, 0x1000193
    add r2, r2, 11

    shfl.idx r3, r2, 3
    shfl.idx r4, r2, 7
    shfl.up r5, r2, 1
    shfl.up r6, r2, 5
    shfl.down r7, r2, 1
    shfl.down r8, r2, 6
    shfl.xor r9, r2, 1
    shfl.xor r10, r2, 4
    shfl.idx r11, r2, 9
    shfl.xor r12, r2, 0xffffffff

    # per-lane source from a register
    mullo r13, r1, 5
    and r13, r13, 7
    shfl.idx r14, r2, r13
    shfl.down r15, r2, r13
    shfl.up r16, r2, r13

    # only even lanes are active
    and r17, r1, 1
    bra.nz r17, odd, join
    shfl.xor r18, r2, 2
    shfl.xor r19, r2, 1
    bra join, join
odd:
    shfl.down r18, r2, 2
join:
    shfl.idx r20, r18, 0
    exit
