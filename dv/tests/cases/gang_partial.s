# threads=20 regs=12 gang=4 smem=0 ctas=3
# A gang of four with only three narrow warps, the last one partial: shuffles across the gang, a divergent branch and stores.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    shfl.xor r4, r1, 9
    and r5, r1, 2
    bra.nz r5, two, join
    add r6, r4, 100
    bra join, join
two:
    mullo r6, r4, 3
join:
    shfl.down r7, r6, 5
    stg [r3], r6
    stg [r3 + 0x100], r7
    exit
