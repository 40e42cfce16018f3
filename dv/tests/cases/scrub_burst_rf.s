# threads=800 regs=40 gang=1 smem=0 ctas=1
# Registers r8 to r31 written, a wait loop, then each of them read exactly once by eight SADs whose three sources share a bank, and a tail loop that keeps every warp resident; the register scrub burst test flips a bit in every lane of one bank's rows during the wait.
    s2r r1, tid
    s2r r2, param
    mullo r4, r1, 0x9e3779b9
    xor r8, r4, 0x08f7e619
    xor r9, r4, 0x19e8f72a
    xor r10, r4, 0x2ad9083b
    xor r11, r4, 0x3bca194c
    xor r12, r4, 0x4cbb2a5d
    xor r13, r4, 0x5dac3b6e
    xor r14, r4, 0x6e9d4c7f
    xor r15, r4, 0x7f8e5d80
    xor r16, r4, 0x807f6e91
    xor r17, r4, 0x91707fa2
    xor r18, r4, 0xa26190b3
    xor r19, r4, 0xb352a1c4
    xor r20, r4, 0xc443b2d5
    xor r21, r4, 0xd534c3e6
    xor r22, r4, 0xe625d4f7
    xor r23, r4, 0xf716e508
    xor r24, r4, 0x0807f619
    xor r25, r4, 0x19f8072a
    xor r26, r4, 0x2ae9183b
    xor r27, r4, 0x3bda294c
    xor r28, r4, 0x4ccb3a5d
    xor r29, r4, 0x5dbc4b6e
    xor r30, r4, 0x6ead5c7f
    xor r31, r4, 0x7f9e6d80
    movi r5, 150
wait:
    sub r5, r5, 1
    bra.nz r5, wait, go
go:
    sad r32, r8, r12, r16
    sad r33, r9, r13, r17
    sad r34, r10, r14, r18
    sad r35, r11, r15, r19
    sad r36, r20, r24, r28
    sad r37, r21, r25, r29
    sad r38, r22, r26, r30
    sad r39, r23, r27, r31
    movi r6, 200
tail:
    sub r6, r6, 1
    bra.nz r6, tail, done
done:
    xor r7, r32, r39
    shl r3, r1, 2
    add r3, r3, r2
    stg [r3], r7
    exit
