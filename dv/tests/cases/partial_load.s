# threads=4 regs=8 gang=1 smem=1024 ctas=4
# Global and shared loads of a half-live warp, meant to run from a random initial state.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    shl r6, r1, 2
    add r4, r1, 40
    stg [r3 + 0x200], r4
    sts [r6], r4
    ldg r5, [r3 + 0x200]
    lds r7, [r6]
    add r5, r5, r7
    stg [r3], r5
    exit
