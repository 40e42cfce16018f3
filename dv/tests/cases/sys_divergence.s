# threads=256 regs=16 gang=1 smem=0 ctas=2 merge=both perf=divergence
# Per-thread pseudo-random branches in a uniform loop, run with merge on and off for the lane utilization ratio.
    s2r r1, tid
    s2r r2, param
    s2r r3, ctaid
    mullo r4, r1, 0x9e3779b1
    add r4, r4, r3
    movi r5, 0
    movi r6, 24
loop:
    mullo r4, r4, 1103515245
    add r4, r4, 12345
    shr r7, r4, 16
    and r7, r7, 1
    bra.z r7, skip, skip
    add r5, r5, r4
    xor r5, r5, r1
    mullo r8, r5, 3
    add r5, r5, r8
    shr r9, r5, 3
    xor r5, r5, r9
skip:
    add r5, r5, 7
    sub r6, r6, 1
    bra.nz r6, loop, done
done:
    shl r10, r1, 2
    add r10, r10, r2
    stg [r10], r5
    exit
