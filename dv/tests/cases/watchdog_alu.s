# threads=256 regs=8 gang=1 smem=0 ctas=4
# ALU work only, 32 lone warps per slice in a counted loop, so that many warps are ready at once; the watchdog test sets the limit to a few dozen cycles.
    s2r r1, tid
    s2r r2, ctaid
    add r3, r1, r2
    movi r4, 12
    movi r5, 1
work:
    mullo r5, r5, 0x01000193
    xor r5, r5, r3
    add r6, r5, r4
    shr r7, r6, 3
    xor r5, r5, r7
    sub r4, r4, 1
    bra.nz r4, work, work_done
work_done:
    add r6, r5, r1
    exit
