# threads=40 regs=10 gang=1 smem=0 ctas=2
# Short CTA of the slot reuse test: some lanes exit early at two points, then the rest meet at a barrier, after storing ctaid * 2048 + tid.
    s2r r1, tid
    s2r r2, ctaid
    s2r r3, param
    shl r4, r1, 2
    add r4, r4, r3
    shl r5, r2, 11
    or r5, r5, r1
    stg [r4], r5

    mullo r5, r1, 5
    add r5, r5, r2
    and r5, r5, 3
    bra.z r5, leave, stay
stay:
    mullo r6, r1, 0x9e3779b1
    and r7, r6, 0x30000
    bra.z r7, leave, stay2
stay2:
    bar
    add r8, r6, r7
    xor r9, r8, r2
    stg [r4 + 0x3000], r9

    # a short loop right before the exit, with no memory access to wait for
    and r5, r1, 1
    add r5, r5, 1
tail:
    mullo r9, r9, 0x01000193
    add r9, r9, r5
    sub r5, r5, 1
    bra.nz r5, tail, end
end:
    exit
leave:
    exit
