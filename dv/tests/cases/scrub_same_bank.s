# threads=128 regs=16 gang=1 smem=0 ctas=2
# Every FFMA reads r0, r4 and r8, which share a bank in any warp slot. The scrub_same_bank test flips single bits in those rows while the loop runs.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    i2f r0, r1
    movi r4, 0x3f000000
    movi r8, 0x3e800000
    movi r12, 0
    movi r13, 200
loop:
    ffma r12, r0, r4, r8
    ffma r14, r0, r4, r8
    fadd r12, r12, r14
    sub r13, r13, 1
    bra.nz r13, loop, done
done:
    stg [r3], r12
    exit
