# threads=40 regs=12 gang=1 smem=1024 ctas=2
# Short CTA of the slot reuse test: shared words exchanged across narrow warps between barriers, after storing ctaid * 2048 + tid. Each thread first reads a shared word that nothing of its CTA wrote, which reads zero in newly placed granules, and writes it last.
    s2r r1, tid
    s2r r2, ctaid
    s2r r3, param
    shl r4, r1, 2
    add r4, r4, r3
    shl r5, r2, 11
    or r5, r5, r1
    stg [r4], r5

    shl r5, r1, 2
    lds r6, [r5 + 0x200]
    mullo r7, r1, 0x45d9f3b
    add r7, r7, r2
    sts [r5], r7
    bar

    # the next thread's word, the last thread wrapping to thread 0
    add r8, r1, 1
    s2r r9, ntid
    setlt r9, r8, r9
    mullo r8, r8, r9
    shl r8, r8, 2
    lds r10, [r8]
    bar
    xor r10, r10, r6
    sts [r5], r10
    bar
    lds r11, [r8]
    sts [r5 + 0x200], r7
    stg [r4 + 0x2000], r11

    # a short loop right before the exit, with no memory access to wait for
    and r9, r1, 1
    add r9, r9, 1
tail:
    mullo r11, r11, 0x01000193
    add r11, r11, r9
    sub r9, r9, 1
    bra.nz r9, tail, end
end:
    exit
