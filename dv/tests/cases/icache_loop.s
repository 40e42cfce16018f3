# threads=8 regs=8 gang=1 smem=0 ctas=1
# One lone warp in a loop of ALU work that fits, with the whole kernel, in one I-cache line; the I-cache parity test flips bits of that line while the loop runs.
    s2r r1, tid
    s2r r2, param
    movi r4, 600
    movi r5, 1
work:
    mullo r5, r5, 0x01000193
    xor r5, r5, r1
    add r6, r5, r4
    shr r7, r6, 3
    xor r5, r5, r7
    sub r4, r4, 1
    bra.nz r4, work, work_done
work_done:
    shl r3, r1, 2
    add r3, r3, r2
    stg [r3], r5
    exit
