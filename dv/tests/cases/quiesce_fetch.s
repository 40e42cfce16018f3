# threads=16 regs=12 gang=1 smem=0 ctas=1
# A four-trip loop with a branch on which the lanes disagree. Its two paths and its tail sit in three further instruction lines, so that the first trip takes a fill miss on each. The quiesce and local-reset sweeps write CTRL around these misses.
    s2r r1, tid
    s2r r2, param
    shl r4, r1, 2
    add r4, r4, r2
    mullo r5, r1, 0x9e3779b9
    movi r6, 4
    movi r7, 0
    movi r10, 0x55
    movi r11, 3
    nop
    nop
    nop
    nop
    nop
loop:
    and r8, r5, 1
    bra.nz r8, odd, join

    # even path, second line
    mullo r9, r5, r11
    add r7, r7, r9
    bra join, join
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop

    # odd path, third line
odd:
    xor r9, r5, r10
    sub r7, r7, r9
    bra join, join
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop

    # fourth line
join:
    shr r5, r5, 1
    add r5, r5, r7
    sub r6, r6, 1
    bra.nz r6, loop, done
done:
    stg [r4], r7
    stg [r4 + 0x40], r5
    exit
