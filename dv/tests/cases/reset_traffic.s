# threads=256 regs=16 gang=1 smem=0 ctas=4
# One line per thread, so 32 warps per CTA keep far more than 64 line reads in flight, with divergent branches between the loads.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 7
    add r3, r3, r2
    ldg r4, [r3]
    and r5, r1, 1
    bra.nz r5, odd, join
    add r6, r4, r1
    bra join, join
odd:
    sub r6, r4, r1
join:
    ldg r7, [r3 + 0x40]
    add r8, r6, r7
    stg [r3 + 0x8], r8
    exit
