# threads=16 regs=12 gang=1 smem=64 ctas=1
# quiesce_fetch with two barriers in its loop, around an exchange of shared words between the two narrow warps. The quiesce and local-reset sweeps write CTRL around its fill misses.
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
    shl r8, r1, 2
    sts [r8], r7
    bar
    xor r9, r8, 0x20
    lds r9, [r9]
    add r7, r7, r9
    bar
    sub r6, r6, 1
    bra.nz r6, loop, done
done:
    stg [r4], r7
    stg [r4 + 0x40], r5
    exit
