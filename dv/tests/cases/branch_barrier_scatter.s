# threads=256 regs=12 gang=1 smem=0 ctas=3
# Lone warps store one word per lane, each lane to a line of its own, right before a barrier, in four rounds; after the first exit a loop with a branch every two or three instructions, which the test runs in gangs of four and of two beside them.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 7
    add r3, r3, r2
    movi r4, 4
rounds:
    add r5, r4, r1
    stg [r3], r5
    bar
    add r3, r3, 4
    sub r4, r4, 1
    bra.nz r4, rounds, rounds_done
rounds_done:
    exit

    s2r r1, tid
    s2r r2, ctaid
    add r3, r1, r2
    movi r4, 16
    movi r5, 0
spin:
    and r6, r3, r4
    bra.z r6, even, join
    add r5, r5, r6
    bra join, join
even:
    xor r5, r5, r4
join:
    sub r4, r4, 1
    bra.nz r4, spin, spin_done
spin_done:
    add r7, r5, r3
    exit
