# threads=32 regs=16 gang=4 smem=0 ctas=2 lsplit=both expect=fault error=0x100500:0x80:2:r error=0x110400:0x80:3:r
# SLVERR and DECERR on the line of a member that missed in a split load. Only the members holding that line halt, with the load's destination unwritten, and the others run on.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 4
    add r3, r3, r2
    shl r4, r1, 2
    add r4, r4, r2
    shr r6, r1, 3
    and r6, r6, 1
    mullo r5, r1, 0x9e3779b9
    movi r11, 0x55
    stg [r3 + 0x400], r5

    add r7, r3, 0x400
    add r8, r3, 0x1400
    sel r9, r6, r7, r8
    ldg r10, [r9]

    # CTA 0 faults in narrow warp 2 and CTA 1 in narrow warp 0, both of which missed
    ldg r11, [r3 + 0x400]
    add r12, r11, r1
    mullo r12, r12, 5
    shfl.xor r13, r12, 8
    shfl.idx r14, r12, 3
    stg [r4], r13
    stg [r4 + 0x100], r14
    exit
