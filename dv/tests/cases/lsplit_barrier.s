# threads=64 regs=24 gang=4 smem=256 ctas=2 lsplit=both
# Threads 32 to 63 wait at the barrier while the other gangs split on a load and run ALU work up to it, where they re-join. A shared-memory exchange across narrow warps and a whole-gang shuffle follow.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 4
    add r3, r3, r2
    shl r4, r1, 2
    add r4, r4, r2
    shr r6, r1, 3
    and r6, r6, 1
    mullo r12, r1, 0x9e3779b9
    shr r20, r1, 5
    bra.nz r20, arrive, arrive
    stg [r3 + 0x400], r12

    add r7, r3, 0x400
    add r8, r3, 0x1400
    sel r9, r6, r7, r8
    ldg r10, [r9]

    ldg r11, [r3 + 0x400]
    add r12, r11, r1
    xor r12, r12, r10
    mullo r12, r12, 3
arrive:
    bar
    shl r13, r1, 2
    sts [r13], r12
    bar
    xor r14, r1, 8
    shl r14, r14, 2
    lds r15, [r14]
    add r15, r15, r12
    shfl.xor r16, r15, 16
    stg [r4], r15
    stg [r4 + 0x100], r16
    exit
