# threads=512 regs=64 gang=4 smem=0 ctas=2
# r5 goes straight into a store of a gang of four; the poison tests plant a double-bit error in r5 of one member, and CTA 1 fits only on the slots of CTA 0.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    add r5, r1, 9
    ldg r6, [r3 + 0x1000]
    stg [r3], r5
    add r7, r6, r5
    stg [r3 + 0x800], r7
    exit
