# threads=32 regs=16 gang=4 smem=0 ctas=2
# A ganged load that hits in the L1 for members 0 and 1 and misses for 2 and 3, followed at once by a divergent branch.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    shl r4, r1, 4
    add r4, r4, r2
    add r4, r4, 0x400
    stg [r4], r1

    # warm the lines of members 0 and 1
    setlt r10, r1, 16
    bra.z r10, warm, warm
    ldg r11, [r4]
warm:
    and r8, r1, 1
    ldg r6, [r4]
    bra.nz r8, odd, join
    add r9, r6, 1
    bra join, join
odd:
    add r9, r6, 2
join:
    stg [r3 + 0x1000], r9
    stg [r3 + 0x1800], r11
    exit
