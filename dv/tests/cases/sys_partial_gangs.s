# threads=20 regs=40 gang=4 smem=0 ctas=1
# Shuffles whose results show the width of each issuing group, so a partial last gang must be placed as the smaller gangs of the placement rule; the partial-gang launch test gives it its own descriptors.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    mullo r4, r1, 0x9e3779b9
    shfl.xor r5, r4, 16
    shfl.xor r6, r4, 8
    shfl.idx r7, r4, 27
    add r8, r5, r6
    xor r8, r8, r7
    stg [r3], r8
    stg [r3 + 0x1000], r7
    exit
