# threads=32 regs=24 gang=4 smem=0 ctas=2 lsplit=both
# A loop of eight rounds, each with a load that hits for the odd narrow warps (one line throughout) and misses for the even ones (a new line each round), and a whole-gang shuffle.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 4
    add r3, r3, r2
    shl r4, r1, 2
    add r4, r4, r2
    shr r6, r1, 3
    and r6, r6, 1
    xor r7, r6, 1
    mullo r7, r7, 0x200

    # the data of every round
    movi r20, 0
    add r8, r3, 0x400
fill:
    mullo r9, r1, 0x10001
    add r9, r9, r20
    stg [r8], r9
    add r8, r8, r7
    add r20, r20, 1
    setlt r10, r20, 8
    bra.nz r10, fill, filled
filled:
    movi r20, 0
    add r8, r3, 0x400
    movi r13, 0
    movi r15, 0
round:
    ldg r11, [r8]
    add r12, r11, r20
    xor r13, r13, r12
    shfl.xor r14, r13, 16
    add r15, r15, r14
    add r8, r8, r7
    add r20, r20, 1
    setlt r10, r20, 8
    bra.nz r10, round, done
done:
    stg [r4], r13
    stg [r4 + 0x100], r15
    exit
