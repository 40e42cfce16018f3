# threads=128 regs=32 gang=1 smem=0 ctas=3
# CTA 0 runs a long loop of SADs that keeps every register-file bank busy with reads, while the later CTAs read r5 before anything writes it (zero in a newly placed CTA), wait, and read r5 again right before the exit; the stride variant of the register scrub and clear test flips a bit of r5 in some warps in between, so a scrub of one CTA's r5 may still be queued when the next CTA is placed on the same rows.
    add r7, r5, 1
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    stg [r3], r7
    s2r r8, ctaid
    bra.z r8, reader, done
    mullo r5, r1, 0x9e3779b9
    movi r4, 40
wait:
    sub r4, r4, 1
    bra.nz r4, wait, last
last:
    add r6, r5, r7
done:
    exit
reader:
    movi r4, 300
    mullo r10, r1, 0x01000193
    xor r11, r10, 0x5bd1e995
    xor r13, r10, 0xc2b2ae35
    xor r14, r10, 0x27d4eb2f
spin:
    sad r9, r10, r11, r9
    sad r12, r13, r14, r12
    sub r4, r4, 1
    bra.nz r4, spin, spun
spun:
    bra done, done
