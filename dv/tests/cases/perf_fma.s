# threads=256 regs=16 gang=4 smem=0 ctas=3 perf=fma
# Convergent FMA and byte-SIMD loop for the lane-issue target: 96 narrow warps in gangs of four, at least seven ALU instructions between global accesses, loads that stay in the L1 after the first pass.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2

    # seed data
    mullo r4, r1, 0x3c6ef35f
    stg [r3], r4
    movi r5, 0x3f800000
    i2f r6, r1
    fmul r6, r6, 0x3b800000
    movi r7, 0x3c003c00
    movi r14, 0x3c003c00
    xor r8, r4, r1
    movi r9, 48
    add r4, r4, 1
    movi r15, 0

loop:
    ldg r10, [r3]
    ffma r5, r5, 0x3f000000, r6
    sad r8, r10, r4, r8
    avg r11, r10, r8
    ffma r12, r5, r6, r5
    hfma2 r7, r7, 0x38003800, r14
    xor r4, r4, r11
    fadd r15, r15, r12
    sad r8, r11, r12, r8
    avg r13, r4, r12
    add r4, r4, r13
    sub r9, r9, 1
    bra.nz r9, loop, done
done:
    xor r5, r15, r8
    add r5, r5, r7
    stg [r3 + 0x400], r5
    exit
