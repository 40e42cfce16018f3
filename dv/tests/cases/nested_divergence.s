# threads=64 regs=16 gang=2 smem=0 ctas=1
# Three levels of nested divergence inside each narrow warp of split gangs, with reconvergence PCs nested and one shared by two levels.
    s2r r1, tid
    movi r2, 0

    and r3, r1, 1
    bra.nz r3, outer_odd, outer_join
    add r2, r2, 1
    and r4, r1, 2
    bra.nz r4, mid_set, mid_join
    add r2, r2, 10
    and r5, r1, 4
    bra.z r5, inner_clear, mid_join
    add r2, r2, 100
    bra mid_join, mid_join
inner_clear:
    add r2, r2, 200
    bra mid_join, mid_join
mid_set:
    add r2, r2, 20
mid_join:
    shfl.xor r6, r2, 2
    add r2, r2, 1000
    bra outer_join, outer_join
outer_odd:
    and r4, r1, 6
    bra.z r4, odd_zero, odd_join
    add r2, r2, 3
    bra odd_join, odd_join
odd_zero:
    add r2, r2, 5
odd_join:
    mullo r2, r2, 3
outer_join:
    shfl.down r7, r2, 1
    add r8, r2, r6
    exit
