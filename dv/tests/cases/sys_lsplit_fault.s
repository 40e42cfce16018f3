# threads=32 regs=16 gang=4 smem=0 ctas=4 lsplit=both expect=fault error=0x100500:0x80:2:r error=0x110400:0x80:3:r error=0x120580:0x80:2:r error=0x130480:0x80:3:r
# SLVERR or DECERR on the line of one member of a ganged load, warm for the odd warps of CTAs 0 and 1 and cold for CTAs 2 and 3. Only the narrow warp holding that line halts, with the load's destination unwritten, and the rest run ALU work and a whole-gang shuffle.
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

    # odd warps of CTAs 0 and 1 bring their data line into the L1, every other warp a line elsewhere
    s2r r7, ctaid
    setltu r7, r7, 2
    and r6, r6, r7
    add r7, r3, 0x400
    add r8, r3, 0x1400
    sel r9, r6, r7, r8
    ldg r10, [r9]

    # the failing line: narrow warp 2, 0, 3 and 1 of CTA 0 to 3
    ldg r11, [r3 + 0x400]
    add r12, r11, r1
    mullo r12, r12, 5
    shfl.xor r13, r12, 8
    shfl.idx r14, r12, 3
    stg [r4], r13
    stg [r4 + 0x100], r14
    exit
