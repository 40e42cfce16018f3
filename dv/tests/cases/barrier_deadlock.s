# threads=16 regs=8 gang=1 smem=0 ctas=1 expect=killed
# A barrier inside a divergent branch: odd threads wait at the barrier while even threads wait at the merge point, so the barrier can never complete and the CTA is killed.
    s2r r1, tid
    and r2, r1, 1
    bra.nz r2, odd, join
    add r3, r1, 1
    bra join, join
odd:
    bar
    add r3, r1, 2
join:
    exit
