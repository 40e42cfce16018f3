# threads=60 regs=16 gang=4 smem=0 ctas=3 lsplit=both
# The members of a split load run ALU work alone up to the exit, where they re-join, with a partial last narrow warp and three CTAs side by side.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 4
    add r3, r3, r2
    shr r6, r1, 3
    and r6, r6, 1
    mullo r5, r1, 0x9e3779b9
    stg [r3 + 0x400], r5

    add r7, r3, 0x400
    add r8, r3, 0x1400
    sel r9, r6, r7, r8
    ldg r10, [r9]

    ldg r11, [r3 + 0x400]
    add r12, r11, r1
    xor r12, r12, r10
    mullo r13, r12, 0x01000193
    fadd r14, r13, r12
    exit
