# threads=32 regs=12 gang=4 smem=0 ctas=2 expect=fault error=0x100400:0x80:2:r error=0x110400:0x80:2:r
# A branch splits the gang, the leader loads a failing line on its own path and halts alone, and the other members re-join at the reconvergence point for a shuffle.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 4
    add r3, r3, r2
    shl r4, r1, 2
    add r4, r4, r2
    shr r5, r1, 3
    movi r6, 0x66
    bra.nz r5, others, joined
    ldg r6, [r3 + 0x400]
    add r6, r6, 1
    bra joined, joined
others:
    mullo r6, r1, 0x9e3779b9
joined:
    shfl.xor r7, r6, 8
    stg [r4], r7
    exit
