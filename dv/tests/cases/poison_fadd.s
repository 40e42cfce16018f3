# threads=64 regs=16 gang=1 smem=0 ctas=4
# An FADD whose result is stored by the next instruction and tested by the branch after it; the poison tests plant a double-bit error in r5 of one thread.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    i2f r4, r1
    movi r5, 0x3f800000
    ldg r6, [r3 + 0x1000]
    fadd r7, r5, r4
    stg [r3], r7
    bra.nz r7, positive, join
    movi r8, 3
    bra join, join
positive:
    movi r8, 5
join:
    add r8, r8, r6
    stg [r3 + 0x800], r8
    exit
