# threads=256 regs=64 gang=1 smem=0 ctas=1
# Thirty-two lone warps whose even lanes write registers of one bank only, so every write is a read-merge-write into that bank. Warp k sits at slot k / 4, and register r of slot w is in bank (r + w) mod 4, so path s writes registers 4 - s mod 4, from the INT and FMA pipes and from a load.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    shr r4, r1, 5
    and r4, r4, 3
    movi r61, 16
    movi r62, 0x3fc00000

    # odd lanes leave, so every later write is partial
    and r63, r1, 1
    bra.nz r63, leave, work
work:
    seteq r63, r4, 0
    bra.nz r63, path0, sum
    seteq r63, r4, 1
    bra.nz r63, path1, sum
    seteq r63, r4, 2
    bra.nz r63, path2, sum

path3:
    add r5, r1, 1
    ffma r9, r62, r62, r62
    add r13, r1, 3
    ffma r17, r62, r62, r62
    add r21, r1, 5
    ffma r25, r62, r62, r62
    add r29, r1, 7
    ffma r33, r62, r62, r62
    add r37, r1, 9
    ffma r41, r62, r62, r62
    add r45, r1, 11
    ldg r49, [r3]
    sub r61, r61, 1
    bra.nz r61, path3, sum
    bra sum, sum

path2:
    add r6, r1, 1
    ffma r10, r62, r62, r62
    add r14, r1, 3
    ffma r18, r62, r62, r62
    add r22, r1, 5
    ffma r26, r62, r62, r62
    add r30, r1, 7
    ffma r34, r62, r62, r62
    add r38, r1, 9
    ffma r42, r62, r62, r62
    add r46, r1, 11
    ldg r50, [r3]
    sub r61, r61, 1
    bra.nz r61, path2, sum
    bra sum, sum

path1:
    add r7, r1, 1
    ffma r11, r62, r62, r62
    add r15, r1, 3
    ffma r19, r62, r62, r62
    add r23, r1, 5
    ffma r27, r62, r62, r62
    add r31, r1, 7
    ffma r35, r62, r62, r62
    add r39, r1, 9
    ffma r43, r62, r62, r62
    add r47, r1, 11
    ldg r51, [r3]
    sub r61, r61, 1
    bra.nz r61, path1, sum
    bra sum, sum

path0:
    add r8, r1, 1
    ffma r12, r62, r62, r62
    add r16, r1, 3
    ffma r20, r62, r62, r62
    add r24, r1, 5
    ffma r28, r62, r62, r62
    add r32, r1, 7
    ffma r36, r62, r62, r62
    add r40, r1, 9
    ffma r44, r62, r62, r62
    add r48, r1, 11
    ldg r52, [r3]
    sub r61, r61, 1
    bra.nz r61, path0, sum

sum:
    add r63, r5, r6
    add r63, r63, r7
    add r63, r63, r8
    add r63, r63, r49
    add r63, r63, r50
    add r63, r63, r51
    add r63, r63, r52
    stg [r3], r63
    exit
leave:
    exit
