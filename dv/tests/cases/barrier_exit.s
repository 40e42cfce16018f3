# threads=96 regs=16 gang=1 smem=512 ctas=2
# Barriers with exited threads: every third thread exits early, narrow warp 5 exits whole, a barrier completes on the last exit, and survivors exchange shared data across warps.
    s2r r1, tid
    shl r2, r1, 2
    mullo r3, r1, 0x45d9f3b

    # warp 5 leaves before any barrier
    shr r4, r1, 3
    seteq r5, r4, 5
    bra.nz r5, leave, stay
stay:
    mullo r6, r1, 0xaaab
    shr r6, r6, 17
    mullo r6, r6, 3
    sub r7, r1, r6
    bra.z r7, leave, round1

round1:
    sts [r2], r3
    bar
    add r9, r1, 24
    and r9, r9, 63
    shl r9, r9, 2
    lds r10, [r9]
    bar

    # writers in warps 0 to 3 only, readers everywhere
    setltu r11, r1, 32
    bra.z r11, skip_write, skip_write
    add r12, r10, r1
    sts [r2 + 256], r12
skip_write:
    bar
    and r13, r1, 31
    shl r13, r13, 2
    lds r14, [r13 + 256]
    exit
leave:
    exit
