# threads=384 regs=12 gang=4 smem=0 ctas=3
# Eight single-word stores per lane, each lane to a line of its own, and after the first exit 60 ALU instructions ending in a store; the test starts CTA 0 in twelve gangs of four at the top and the 64 lone warps of CTAs 1 and 2 at the ALU work.
    s2r r1, tid
    s2r r2, param
    shl r4, r1, 7
    add r4, r4, r2
    add r6, r1, 1
    stg [r4 + 0], r6
    add r6, r1, 2
    stg [r4 + 4], r6
    add r6, r1, 3
    stg [r4 + 8], r6
    add r6, r1, 4
    stg [r4 + 12], r6
    add r6, r1, 5
    stg [r4 + 16], r6
    add r6, r1, 6
    stg [r4 + 20], r6
    add r6, r1, 7
    stg [r4 + 24], r6
    add r6, r1, 8
    stg [r4 + 28], r6
    exit

    s2r r1, tid
    s2r r2, param
    shl r4, r1, 2
    add r4, r4, r2
    mullo r6, r1, 0x9e3779b9
    movi r7, 0
    movi r9, 0
    mullo r6, r6, 0x01000193
    xor r6, r6, r1
    add r7, r7, r6
    shr r8, r6, 3
    xor r7, r7, r8
    sad r9, r6, r7, r9
    mullo r6, r6, 0x01000193
    xor r6, r6, r1
    add r7, r7, r6
    shr r8, r6, 4
    xor r7, r7, r8
    sad r9, r6, r7, r9
    mullo r6, r6, 0x01000193
    xor r6, r6, r1
    add r7, r7, r6
    shr r8, r6, 5
    xor r7, r7, r8
    sad r9, r6, r7, r9
    mullo r6, r6, 0x01000193
    xor r6, r6, r1
    add r7, r7, r6
    shr r8, r6, 6
    xor r7, r7, r8
    sad r9, r6, r7, r9
    mullo r6, r6, 0x01000193
    xor r6, r6, r1
    add r7, r7, r6
    shr r8, r6, 7
    xor r7, r7, r8
    sad r9, r6, r7, r9
    mullo r6, r6, 0x01000193
    xor r6, r6, r1
    add r7, r7, r6
    shr r8, r6, 3
    xor r7, r7, r8
    sad r9, r6, r7, r9
    mullo r6, r6, 0x01000193
    xor r6, r6, r1
    add r7, r7, r6
    shr r8, r6, 4
    xor r7, r7, r8
    sad r9, r6, r7, r9
    mullo r6, r6, 0x01000193
    xor r6, r6, r1
    add r7, r7, r6
    shr r8, r6, 5
    xor r7, r7, r8
    sad r9, r6, r7, r9
    mullo r6, r6, 0x01000193
    xor r6, r6, r1
    add r7, r7, r6
    shr r8, r6, 6
    xor r7, r7, r8
    stg [r4], r7
    stg [r4 + 0x400], r9
    exit
