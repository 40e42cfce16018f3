# threads=768 regs=24 gang=4 smem=0 ctas=1 perf=fma
# Convergent FP32 FMA and byte-SIMD loop over 96 narrow warps in gangs of four, measured for the lane-issue rate.
    s2r r1, tid
    s2r r2, param
    i2f r3, r1
    movi r4, 0x3f800000
    movi r5, 0x3e800000
    mullo r10, r1, 0x01010101
    xor r11, r10, 0x5a5a5a5a
    movi r14, 64
loop:
    ffma r6, r3, r5, r6
    ffma r7, r3, r4, r7
    sad r12, r10, r11, r12
    avg r15, r10, r11
    ffma r8, r5, r5, r8
    ffma r9, r3, r5, r9
    sad r13, r11, r15, r13
    avg r16, r15, r11
    ffma r6, r4, r5, r6
    ffma r7, r5, r3, r7
    sad r12, r16, r10, r12
    xor r10, r10, r16
    ffma r8, r4, r4, r8
    ffma r9, r5, r4, r9
    sad r13, r10, r11, r13
    sub r14, r14, 1
    bra.nz r14, loop, done
done:
    shl r17, r1, 2
    add r17, r17, r2
    stg [r17], r6
    stg [r17 + 0x1000], r7
    stg [r17 + 0x2000], r8
    stg [r17 + 0x3000], r9
    stg [r17 + 0x4000], r12
    stg [r17 + 0x5000], r13
    exit
