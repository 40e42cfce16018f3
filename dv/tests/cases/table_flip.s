# threads=64 regs=16 gang=1 smem=0 ctas=4
# A loop with a divergent branch in every iteration, so every warp sends table events throughout.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    movi r4, 60
loop:
    and r5, r4, r1
    and r5, r5, 1
    bra.nz r5, odd, join
    add r6, r6, r4
    bra join, join
odd:
    mullo r7, r4, 3
    add r6, r6, r7
join:
    sub r4, r4, 1
    bra.nz r4, loop, done
done:
    stg [r3], r6
    exit
