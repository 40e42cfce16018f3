# threads=24 regs=14 gang=1 smem=0 ctas=2
# Short CTA of the slot reuse test: a divergent if-else with a nested if-else, and a loop of one to four trips that differs per thread, after storing ctaid * 2048 + tid.
    s2r r1, tid
    s2r r2, ctaid
    s2r r3, param
    shl r4, r1, 2
    add r4, r4, r3
    shl r5, r2, 11
    or r5, r5, r1
    stg [r4], r5

    add r5, r1, r2
    and r5, r5, 3
    bra.nz r5, rest, join
    mullo r6, r1, 7
    add r6, r6, r2
    bra join, join
rest:
    seteq r7, r5, 2
    bra.z r7, odd, inner
    mullo r6, r1, 13
    bra inner, inner
odd:
    sub r6, r2, r1
inner:
    xor r6, r6, r5
join:
    add r8, r6, r9

    and r10, r1, 3
    add r10, r10, 1
again:
    mullo r8, r8, 0x01000193
    add r8, r8, r10
    sub r10, r10, 1
    bra.nz r10, again, after
after:
    stg [r4 + 0x2000], r8

    # a short loop right before the exit, with no memory access to wait for
    and r11, r1, 1
    add r11, r11, 1
tail:
    mullo r8, r8, 0x01000193
    add r8, r8, r11
    sub r11, r11, 1
    bra.nz r11, tail, end
end:
    exit
