# threads=256 regs=16 gang=1 smem=0 ctas=2 merge=both perf=divergence
# Random per-thread branches from a xorshift generator in every thread; lane utilization with merging is compared against the same kernel with merging disabled.
    s2r r1, tid
    s2r r2, ctaid
    mullo r3, r1, 0x9e3779b9
    add r3, r3, r2
    add r3, r3, 0x6a09e667
    movi r4, 0
    movi r5, 24

loop:
    shl r6, r3, 13
    xor r3, r3, r6
    shr r6, r3, 17
    xor r3, r3, r6
    shl r6, r3, 5
    xor r3, r3, r6

    and r7, r3, 1
    bra.nz r7, heads, join1
    add r4, r4, r3
    mullo r8, r4, 3
    xor r4, r4, r8
    shr r8, r4, 7
    add r4, r4, r8
    bra join1, join1
heads:
    sub r4, r4, r3
    mullo r8, r4, 5
    xor r4, r4, r8
    shl r8, r4, 3
    sub r4, r4, r8
join1:

    and r9, r3, 0x100
    bra.z r9, join2, join2
    avg r4, r4, r3
    sad r4, r3, r4, r4
    mulhiu r8, r4, r3
    xor r4, r4, r8
join2:
    sub r5, r5, 1
    bra.nz r5, loop, done
done:
    exit
