# threads=64 regs=8 gang=1 smem=0 ctas=48
# A load and a store right before exit, so a CTA placed at once in the freed slots must still find r5 and r6 zero.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    stg [r3], r5
    stg [r3 + 0x100], r6
    mullo r4, r1, 0x9e3779b1
    stg [r3 + 0x200], r4
    ldg r5, [r3 + 0x200]
    stg [r3 + 0x300], r4
    ldg r6, [r3 + 0x300]
    exit
