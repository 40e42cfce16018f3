# threads=16 regs=8 gang=1 smem=1024 ctas=16
# Sixteen CTAs of two narrow warps, all resident at once. Warp 0 waits at the barrier while warp 1 loops, so every CTA barrier holds arrivals in the same cycles.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r4, r3, r2
    mullo r5, r1, 0x9e3779b1
    sts [r3], r5
    shr r6, r1, 3
    bra.z r6, wait, wait

    # warp 1 spins long enough for every CTA to be placed
    movi r7, 200
spin:
    xor r5, r5, r7
    add r5, r5, 0x1234
    sub r7, r7, 1
    bra.nz r7, spin, wait
wait:
    sts [r3], r5
    bar
    xor r7, r1, 8
    shl r7, r7, 2
    lds r6, [r7]
    stg [r4], r6
    exit
