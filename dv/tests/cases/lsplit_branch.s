# threads=64 regs=20 gang=4 smem=0 ctas=2 lsplit=both
# A divergent branch right after a split load, once on a register set before the load and once on the loaded word itself, each followed by a whole-gang shuffle.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 4
    add r3, r3, r2
    shl r4, r1, 2
    add r4, r4, r2
    shr r6, r1, 3
    and r6, r6, 1
    mullo r5, r1, 0x9e3779b9
    stg [r3 + 0x400], r5
    and r7, r1, 8
    stg [r3 + 0x800], r7

    # odd warps bring both data lines into the L1, even warps two lines elsewhere
    add r8, r3, 0x400
    add r9, r3, 0x1400
    sel r10, r6, r8, r9
    ldg r18, [r10]
    ldg r19, [r10 + 0x400]

    ldg r11, [r3 + 0x400]
    bra.nz r6, odd_side, first_join
    add r12, r11, 100
    bra first_join, first_join
odd_side:
    mullo r12, r11, 3
first_join:
    shfl.xor r13, r12, 8

    ldg r15, [r3 + 0x800]
    bra.nz r15, second_odd, second_join
    sub r16, r13, r1
    bra second_join, second_join
second_odd:
    add r16, r13, r15
second_join:
    shfl.idx r17, r16, 13
    xor r17, r17, r19
    stg [r4], r12
    stg [r4 + 0x100], r13
    stg [r4 + 0x200], r16
    stg [r4 + 0x300], r17
    exit
