# threads=256 regs=32 gang=1 smem=0 ctas=3
# Registers r8 to r31 written, a wait loop, then each of them read exactly once as the second source of an add chain; the record staging test flips bits in them while the warps wait.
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
    movi r5, 0
wait:
    sub r4, r4, 1
    bra.nz r4, wait, go
go:
    add r5, r5, r8
    add r5, r5, r9
    add r5, r5, r10
    add r5, r5, r11
    add r5, r5, r12
    add r5, r5, r13
    add r5, r5, r14
    add r5, r5, r15
    add r5, r5, r16
    add r5, r5, r17
    add r5, r5, r18
    add r5, r5, r19
    add r5, r5, r20
    add r5, r5, r21
    add r5, r5, r22
    add r5, r5, r23
    add r5, r5, r24
    add r5, r5, r25
    add r5, r5, r26
    add r5, r5, r27
    add r5, r5, r28
    add r5, r5, r29
    add r5, r5, r30
    add r5, r5, r31
    shl r3, r1, 2
    add r3, r3, r2
    stg [r3], r5
    exit
