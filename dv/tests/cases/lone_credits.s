# threads=256 regs=8 gang=4 smem=0 ctas=2
# Two divergent branches and a barrier in each of 24 rounds, then a store; the code after the first exit runs 48 rounds of the same branches without the barrier. The credit test runs the first part in gangs of four, in pairs and in lone warps, and the second part in lone warps beside them.
    s2r r1, tid
    s2r r2, param
    movi r4, 24
    movi r5, 0
round:
    and r6, r1, r4
    bra.z r6, even, join
    add r5, r5, r6
    bra join, join
even:
    xor r5, r5, r4
join:
    and r7, r1, 5
    bra.nz r7, skip, skip
    add r5, r5, r4
skip:
    bar
    sub r4, r4, 1
    bra.nz r4, round, done
done:
    shl r3, r1, 2
    add r3, r3, r2
    stg [r3], r5
    exit

    s2r r1, tid
    s2r r2, param
    movi r4, 48
    movi r5, 0
spin:
    and r6, r1, r4
    bra.z r6, spin_even, spin_join
    add r5, r5, r6
    bra spin_join, spin_join
spin_even:
    xor r5, r5, r4
spin_join:
    and r7, r1, 5
    bra.nz r7, spin_skip, spin_skip
    add r5, r5, r4
spin_skip:
    sub r4, r4, 1
    bra.nz r4, spin, spin_done
spin_done:
    shl r3, r1, 2
    add r3, r3, r2
    stg [r3], r5
    exit
