# threads=32 regs=16 gang=4 smem=0 ctas=4 lsplit=both expect=fault error=0x100900:0x80:2:w error=0x110900:0x80:2:w error=0x120900:0x80:2:w error=0x130900:0x80:2:w
# A store whose line fails for narrow warp 2 right after the ALU work of a split load. The gang re-joins at the store and halts there as one group.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 4
    add r3, r3, r2
    shl r4, r1, 2
    add r4, r4, r2
    shr r6, r1, 3
    and r6, r6, 1
    mullo r5, r1, 0x9e3779b9
    stg [r3 + 0x400], r5

    # odd warps of CTAs 0 and 1 bring their data line into the L1, every other warp a line elsewhere
    s2r r7, ctaid
    setltu r7, r7, 2
    and r6, r6, r7
    add r7, r3, 0x400
    add r8, r3, 0x1400
    sel r9, r6, r7, r8
    ldg r10, [r9]

    ldg r11, [r3 + 0x400]
    add r12, r11, r1
    mullo r12, r12, 3
    stg [r3 + 0x800], r12
    add r12, r12, 1
    stg [r4 + 0x200], r12
    exit
