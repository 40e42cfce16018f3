# threads=256 regs=32 gang=1 smem=0 ctas=1
# Thirty-two lone warps whose even lanes write registers of one bank only, so every write is a read-merge-write into that bank. Warp k sits at slot k / 4, and register r of slot w is in bank (r + w) mod 4, so path s writes registers 4 - s mod 4.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    shr r4, r1, 5
    and r4, r4, 3
    movi r30, 24

    # odd lanes leave, so every later write is partial
    and r29, r1, 1
    bra.nz r29, leave, work
work:
    seteq r31, r4, 0
    bra.nz r31, path0, sum
    seteq r31, r4, 1
    bra.nz r31, path1, sum
    seteq r31, r4, 2
    bra.nz r31, path2, sum

path3:
    add r5, r1, 1
    add r9, r1, 2
    add r13, r1, 3
    add r17, r1, 4
    add r21, r1, 5
    add r25, r1, 6
    sub r30, r30, 1
    bra.nz r30, path3, sum
    bra sum, sum
path2:
    add r6, r1, 1
    add r10, r1, 2
    add r14, r1, 3
    add r18, r1, 4
    add r22, r1, 5
    add r26, r1, 6
    sub r30, r30, 1
    bra.nz r30, path2, sum
    bra sum, sum
path1:
    add r7, r1, 1
    add r11, r1, 2
    add r15, r1, 3
    add r19, r1, 4
    add r23, r1, 5
    add r27, r1, 6
    sub r30, r30, 1
    bra.nz r30, path1, sum
    bra sum, sum
path0:
    add r8, r1, 1
    add r12, r1, 2
    add r16, r1, 3
    add r20, r1, 4
    add r24, r1, 5
    add r28, r1, 6
    sub r30, r30, 1
    bra.nz r30, path0, sum

sum:
    add r31, r5, r6
    add r31, r31, r7
    add r31, r31, r8
    add r31, r31, r9
    add r31, r31, r10
    add r31, r31, r11
    add r31, r31, r12
    add r31, r31, r28
    stg [r3], r31
    exit
leave:
    exit
