# threads=8 regs=8 gang=1 smem=0 ctas=1
# One warp loads a word per lane and stores it back with its thread index added. The axi_stall_load test holds ARREADY low when the load issues.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    ldg r4, [r3]
    add r4, r4, r1
    stg [r3 + 0x40], r4
    exit
