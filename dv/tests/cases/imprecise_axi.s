# threads=64 regs=16 gang=1 smem=0 ctas=1 expect=fault error=0x100000:0x80:2:r
# Warp 0 takes SLVERR on its first load, which a second load, a store and ALU work follow, while the other warps load in a long loop; the imprecise test runs it with CTRL.precise clear.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 4
    add r3, r3, r2
    ldg r4, [r3]
    ldg r9, [r3 + 0x1000]
    add r10, r9, 1
    stg [r3 + 0x1800], r10
    movi r5, 40
loop:
    ldg r6, [r3 + 0x400]
    add r7, r7, r6
    add r7, r7, r5
    sub r5, r5, 1
    bra.nz r5, loop, done
done:
    add r7, r7, r4
    stg [r3 + 0x800], r7
    exit
