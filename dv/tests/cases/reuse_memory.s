# threads=24 regs=13 gang=1 smem=0 ctas=2
# Short CTA of the slot reuse test: a global store and its reload, a word that nothing writes, and a store and load with every lane on a line of its own, after storing ctaid * 2048 + tid.
    s2r r1, tid
    s2r r2, ctaid
    s2r r3, param
    shl r4, r1, 2
    add r4, r4, r3
    shl r5, r2, 11
    or r5, r5, r1
    stg [r4], r5

    mullo r5, r1, 0x01000193
    add r5, r5, r2
    stg [r4 + 0x2000], r5
    ldg r6, [r4 + 0x2000]
    ldg r9, [r4 + 0x3000]
    add r7, r6, r9

    shl r10, r1, 7
    add r10, r10, r3
    stg [r10 + 0x8000], r7
    ldg r11, [r10 + 0x8000]
    add r12, r11, 1
    stg [r4 + 0x4000], r12

    # a short loop right before the exit, with no memory access to wait for
    and r9, r1, 1
    add r9, r9, 1
tail:
    mullo r12, r12, 0x01000193
    add r12, r12, r9
    sub r9, r9, 1
    bra.nz r9, tail, end
end:
    exit
