# threads=512 regs=64 gang=4 smem=0 ctas=2
# r5 is the condition of a branch of a gang of four; the poison tests plant a double-bit error in r5 of one member, and CTA 1 fits only on the slots of CTA 0.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    and r5, r1, 1
    ldg r6, [r3 + 0x1000]
    bra.nz r5, odd, join
    movi r8, 3
    bra join, join
odd:
    movi r8, 5
join:
    add r8, r8, r6
    stg [r3], r8
    exit
