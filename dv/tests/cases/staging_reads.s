# threads=256 regs=56 gang=1 smem=0 ctas=3
# Registers r8 to r31 written, a wait loop, then each of them read exactly once by independent adds into r32 to r55; the record staging test flips bits in them while the warps wait.
    s2r r1, tid
    s2r r2, param
    add r8, r1, 8
    add r9, r1, 9
    add r10, r1, 10
    add r11, r1, 11
    add r12, r1, 12
    add r13, r1, 13
    add r14, r1, 14
    add r15, r1, 15
    add r16, r1, 16
    add r17, r1, 17
    add r18, r1, 18
    add r19, r1, 19
    add r20, r1, 20
    add r21, r1, 21
    add r22, r1, 22
    add r23, r1, 23
    add r24, r1, 24
    add r25, r1, 25
    add r26, r1, 26
    add r27, r1, 27
    add r28, r1, 28
    add r29, r1, 29
    add r30, r1, 30
    add r31, r1, 31
    movi r4, 120
wait:
    sub r4, r4, 1
    bra.nz r4, wait, go
go:
    add r32, r1, r8
    add r33, r1, r9
    add r34, r1, r10
    add r35, r1, r11
    add r36, r1, r12
    add r37, r1, r13
    add r38, r1, r14
    add r39, r1, r15
    add r40, r1, r16
    add r41, r1, r17
    add r42, r1, r18
    add r43, r1, r19
    add r44, r1, r20
    add r45, r1, r21
    add r46, r1, r22
    add r47, r1, r23
    add r48, r1, r24
    add r49, r1, r25
    add r50, r1, r26
    add r51, r1, r27
    add r52, r1, r28
    add r53, r1, r29
    add r54, r1, r30
    add r55, r1, r31
    shl r3, r1, 2
    add r3, r3, r2
    stg [r3], r55
    exit
