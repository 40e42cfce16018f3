# threads=32 regs=8 gang=2 smem=0 ctas=2 expect=fault error=0x100880:0x80:2:r
# A 16-byte stride load whose first group spans two lines, the second of them answered with SLVERR. The narrow warp holding that line halts at the load with its registers untouched, and its gang partner, the other group and CTA 1 finish.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 4
    add r3, r3, r2
    shl r5, r1, 2
    add r5, r5, r2
    movi r4, 0x77
    ldg r4, [r3 + 0x800]
    add r4, r4, 1
    stg [r5 + 0x2000], r4
    exit
