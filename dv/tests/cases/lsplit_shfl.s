# threads=64 regs=16 gang=4 smem=0 ctas=2 lsplit=both
# A ganged load that hits for the odd narrow warps and misses for the even ones, ALU work on the loaded word, then shuffles across the whole gang after the split.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 4
    add r3, r3, r2
    shl r4, r1, 2
    add r4, r4, r2
    shr r6, r1, 3
    and r6, r6, 1
    mullo r5, r1, 0x9e3779b9
    add r5, r5, 17
    stg [r3 + 0x400], r5

    # odd warps bring their data line into the L1, even warps a line elsewhere
    add r7, r3, 0x400
    add r8, r3, 0x1400
    sel r9, r6, r7, r8
    ldg r10, [r9]

    ldg r11, [r3 + 0x400]
    add r12, r11, r1
    mullo r12, r12, 7
    xor r12, r12, r10
    sub r12, r12, r6

    shfl.xor r13, r12, 16
    shfl.idx r14, r12, 29
    shfl.down r15, r12, 9
    stg [r4], r13
    stg [r4 + 0x100], r14
    stg [r4 + 0x200], r15
    exit
