# threads=64 regs=24 gang=2 smem=0 ctas=1
# SAD with accumulate and byte AVG on byte patterns with 0x00 and 0xff lanes, a wrapping accumulator and immediate B.
    s2r r1, tid
    mullo r2, r1, 0x01010101
    mullo r3, r1, 0x3b9aca07
    xor r4, r3, 0xff00ff00
    movi r5, 0xffffff00
    add r5, r5, r1

    sad r6, r2, r3, r0
    sad r7, r3, r4, r5
    sad r8, r4, 0x00ff7f80, r6
    sad r9, r3, r3, r1
    movi r10, 0xffffffff
    sad r11, r10, r0, r10
    avg r12, r2, r3
    avg r13, r3, r4
    avg r14, r10, r10
    avg r15, r10, r0
    avg r16, r4, 0x01fe7f80

    # chained accumulate
    sad r17, r12, r13, r7
    sad r17, r14, r15, r17
    avg r18, r17, r16
    exit
