# threads=512 regs=64 gang=4 smem=0 ctas=2
# sys_lsplit_kill in a CTA that fills the core, so the next CTA is placed in the killed CTA's slots as soon as they are freed and must not see its late split decisions or fills.
    s2r r1, tid
    s2r r2, param
    movi r5, 0x3f800000
    shl r3, r1, 4
    add r3, r3, r2
    shl r4, r1, 2
    add r4, r4, r2
    shr r6, r1, 3
    and r6, r6, 1
    mullo r7, r1, 0x9e3779b9
    stg [r3 + 0x400], r7

    add r7, r3, 0x400
    add r8, r3, 0x4400
    sel r9, r6, r7, r8
    ldg r10, [r9]

    ldg r11, [r3 + 0x400]
    fadd r12, r11, r5
    add r13, r12, r1
    xor r13, r13, r10
    shfl.xor r14, r13, 16
    stg [r4 + 0x8000], r14
    stg [r4 + 0x9000], r12
    exit
