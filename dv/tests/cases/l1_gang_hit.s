# threads=32 regs=12 gang=4 smem=0 ctas=1
# A gang of four loads one whole line, runs a delay loop and loads the line again, which then hits in the L1; the L1 parity tests flip bits of that line in between.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    ldg r5, [r3 + 0x2000]
    add r6, r5, r1
    movi r4, 150
delay:
    mullo r6, r6, 0x01000193
    xor r6, r6, r1
    sub r4, r4, 1
    bra.nz r4, delay, delay_done
delay_done:
    ldg r7, [r3 + 0x2000]
    add r8, r7, r6
    stg [r3], r8
    exit
