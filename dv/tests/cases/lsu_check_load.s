# threads=8 regs=12 gang=1 smem=0 ctas=2
# Every CTA reads eight words of one shared line, lane l word 4l + 1, after 16 loop trips per ctaid, so that later CTAs merge into the first CTA's miss. Each stores what it read plus its ctaid.
    s2r r1, tid
    s2r r2, param
    s2r r3, ctaid
    shl r4, r1, 4
    mullo r5, r3, 16
    add r5, r5, 1
delay:
    sub r5, r5, 1
    bra.nz r5, delay, loaded
loaded:
    movi r6, 0x80004
    add r6, r6, r4
    ldg r7, [r6]
    add r8, r7, r3
    shl r9, r1, 2
    add r9, r9, r2
    stg [r9 + 0x100], r8
    exit
