# threads=256 regs=15 gang=1 smem=0 ctas=2
# Background of the slot reuse test: each trip loads from a new line, runs an inner loop of SAD and MULLO on the loaded word and stores. The trip count is held at param + 0xfff0 (1 to 96) and the inner count at param + 0xfff4 (1 to 16), then FFMA work and two more stores follow.
    s2r r1, tid
    s2r r2, ctaid
    s2r r3, param
    ldg r5, [r3 + 0xfff0]
    maxu r5, r5, 1
    minu r5, r5, 96
    ldg r12, [r3 + 0xfff4]
    maxu r12, r12, 1
    minu r12, r12, 16
    shl r4, r1, 2
    add r4, r4, r3
    add r13, r4, 0x4000
    mullo r6, r1, 0x9e3779b1
    add r6, r6, r2

    # the lines read are never written, so every word is zero
trip:
    ldg r11, [r13]
    add r13, r13, 0x80
    add r14, r12, 0
spin:
    sad r8, r6, r11, r8
    mullo r6, r6, 0x01000193
    sub r14, r14, 1
    bra.nz r14, spin, spun
spun:
    stg [r4 + 0x2000], r8
    sub r5, r5, 1
    bra.nz r5, trip, done

done:
    i2f r7, r8
    movi r9, 0x3f800000
    ffma r7, r7, 0x3f000000, r9
    mullo r10, r8, r6
    stg [r4 + 0x3000], r10
    stg [r4 + 0x8000], r7
    exit
