# threads=8 regs=8 gang=1 smem=0 ctas=1
# Lanes 0 to 3 load from the parameter line and lanes 4 to 7 from a line 4 KB above it, so the load waits in its return slot for the second line. The ret_sbe and ret_dbe tests flip bits of lane 0 while it waits.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    shr r5, r1, 2
    shl r5, r5, 12
    add r5, r5, r3
    ldg r4, [r5]
    add r4, r4, r1
    stg [r3 + 0x80], r4
    exit
