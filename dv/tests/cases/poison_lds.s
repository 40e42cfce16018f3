# threads=64 regs=16 gang=1 smem=1024 ctas=4
# A shared load of a word nobody writes, stored by the next instruction and tested by the branch after it; the poison tests plant a double-bit error in that word for one thread.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    shl r4, r1, 2
    ldg r6, [r3 + 0x1000]
    lds r7, [r4 + 0x100]
    stg [r3], r7
    bra.nz r7, nonzero, join
    movi r8, 3
    bra join, join
nonzero:
    movi r8, 5
join:
    add r8, r8, r6
    stg [r3 + 0x800], r8
    exit
