# threads=8 regs=8 gang=1 smem=0 ctas=16 expect=fault error=0x100000:0x100000:2:w
# A store answered with SLVERR followed at once by exit, in every CTA.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    add r4, r1, 100
    stg [r3], r4
    exit
