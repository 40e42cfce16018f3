# threads=64 regs=8 gang=1 smem=0 ctas=4
# Single-word global stores, each lane to its own 128-byte line, eight rounds per thread across 32 warps, so every warp is back at the LSU within the watchdog limit.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 7
    add r3, r3, r2
    movi r4, 8
loop:
    add r5, r4, r1
    stg [r3], r5
    add r3, r3, 4
    sub r4, r4, 1
    bra.nz r4, loop, done
done:
    exit
