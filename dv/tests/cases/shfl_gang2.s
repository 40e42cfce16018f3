# threads=64 regs=24 gang=2 smem=0 ctas=2
# Shuffles across a joined gang of two (16 lanes): lanes that cross into the other member, sources past lane 15, and a register-chosen source.
    s2r r1, tid
    s2r r2, ctaid
    mullo r3, r1, 0x2c1b3c6d
    add r3, r3, r2

    shfl.idx r4, r3, 12
    shfl.up r5, r3, 8
    shfl.down r6, r3, 9
    shfl.xor r7, r3, 8
    shfl.xor r8, r3, 15
    shfl.idx r9, r3, 16
    shfl.down r10, r3, 15
    shfl.up r11, r3, 16

    # reverse the 16 lanes
    and r12, r1, 15
    sub r13, r0, r12
    add r13, r13, 15
    shfl.idx r14, r3, r13

    # butterfly sum over the gang
    shfl.xor r15, r3, 1
    add r16, r3, r15
    shfl.xor r15, r16, 2
    add r16, r16, r15
    shfl.xor r15, r16, 4
    add r16, r16, r15
    shfl.xor r15, r16, 8
    add r16, r16, r15
    exit
