# threads=8 regs=12 gang=1 smem=0 ctas=3
# CTA c reads the line of CTA c + 1 and then stores to its own line at 0x90000 + 128c, after 16 loop trips per ctaid, so each store's piece waits in the write table until the previous CTA's read of that line returns.
    s2r r1, tid
    s2r r2, ctaid
    shl r3, r1, 2
    mullo r4, r2, 16
    add r4, r4, 1
delay:
    sub r4, r4, 1
    bra.nz r4, delay, started
started:
    shl r5, r2, 7
    add r5, r5, r3
    movi r6, 0x90000
    add r5, r5, r6
    ldg r7, [r5 + 0x80]
    mullo r8, r1, 0x01000193
    add r8, r8, r2
    add r8, r8, 0x55
    stg [r5], r8
    add r9, r7, r8
    exit
