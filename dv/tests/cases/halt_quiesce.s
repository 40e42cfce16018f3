# threads=64 regs=16 gang=1 smem=0 ctas=1 expect=fault error=0x100000:0x20:2:r
# Warp 0 takes SLVERR on its first load and halts while the other warps keep loading in a long loop.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    ldg r4, [r3]
    movi r5, 40
loop:
    ldg r6, [r3 + 0x400]
    add r7, r7, r6
    add r7, r7, r5
    sub r5, r5, 1
    bra.nz r5, loop, done
done:
    stg [r3 + 0x800], r7
    exit
