# threads=32 regs=48 gang=1 smem=0 ctas=2
# Every INT op with register and immediate B on operands hashed from tid and ctaid, including equal and sign-crossing pairs.
    s2r r1, tid
    s2r r2, ctaid
    s2r r3, ntid
    s2r r40, param

    # operands a (r4) and b (r5)
    mullo r4, r1, 0x9e3779b9
    add r4, r4, r2
    mullo r5, r1, 0x85ebca6b
    xor r5, r5, r4
    and r6, r1, 7
    seteq r6, r6, 5
    sel r5, r6, r4, r5          # lane 5 of each warp gets a == b

    # arithmetic and logic
    add r7, r4, r5
    sub r8, r4, r5
    and r9, r4, r5
    or r10, r4, r5
    xor r11, r4, r5
    shl r12, r4, r5
    shr r13, r4, r5
    sra r14, r4, r5
    min r15, r4, r5
    max r16, r4, r5
    minu r17, r4, r5
    maxu r18, r4, r5

    # compares
    seteq r19, r4, r5
    setne r20, r4, r5
    setlt r21, r4, r5
    setle r22, r4, r5
    setltu r23, r4, r5
    setleu r24, r4, r5

    # select and multiply
    and r25, r1, 1
    sel r26, r25, r4, r5
    mullo r27, r4, r5
    mulhi r28, r4, r5
    mulhiu r29, r4, r5

    # immediate B
    add r30, r4, -7
    sub r31, r4, 0x7fffffff
    shl r32, r4, 33
    sra r33, r4, 31
    shr r34, r4, 0xffffffe1
    setlt r35, r4, -1
    setltu r36, r4, 0x80000000
    sel r37, r25, 0x12345678, r5
    mulhi r38, r4, -3
    mulhiu r39, r4, 0xffffffff
    min r41, r4, 0x80000000
    maxu r42, r4, 1

    # move and special registers
    movi r43, 0xdeadbeef
    movi r44, -1
    nop
    add r45, r3, r40
    setle r46, r1, r3
    exit
