# threads=32 regs=16 gang=4 smem=0 ctas=4 lsplit=both expect=fault error=0x100500:0x80:2:r error=0x110400:0x80:3:r error=0x120580:0x80:2:r error=0x130480:0x80:3:r
# The failing member load of sys_lsplit_fault with a whole-gang shuffle of the loaded word right after it.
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
    shfl.xor r13, r11, 8
    shfl.down r14, r11, 9
    add r12, r13, r14
    stg [r4], r12
    exit
