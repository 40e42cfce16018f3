# threads=64 regs=8 gang=1 smem=0 ctas=1
# Eight lone warps in a long loop of ALU work, so that every warp is ready whenever quiesce holds it; the test quiesces for longer than the watchdog limit and resumes.
    s2r r1, tid
    s2r r2, param
    movi r4, 400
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
