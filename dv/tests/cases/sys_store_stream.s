# threads=256 regs=12 gang=1 smem=0 ctas=3
# Single-word stores, each lane to a line of its own, and after the first exit straight-line ALU work ending in two stores; the store-stream test starts CTA 0 in gangs of four at the top and the others at the ALU work.
    s2r r1, tid
    s2r r2, param
    shl r4, r1, 7
    add r4, r4, r2
    add r6, r1, 1
    stg [r4 + 0], r6
    add r6, r1, 2
    stg [r4 + 4], r6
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
    sad r9, r6, r7, r9
    mullo r6, r6, 0x01000193
    xor r6, r6, r1
    add r7, r7, r6
    shr r8, r6, 7
    xor r7, r7, r8
    sad r9, r6, r7, r9
    stg [r4], r7
    stg [r4 + 0x400], r9
    exit
