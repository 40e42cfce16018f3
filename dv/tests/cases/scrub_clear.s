# threads=128 regs=32 gang=1 smem=0 ctas=3
# CTA 0 runs a loop of SADs whose three sources and destination share a bank, which keeps every register-file bank busy. The later CTAs read r5 first and, after a wait, r5, r9 to r29 in steps of 4 (one bank) before anything writes them, which must give zero in a newly placed CTA, then write them, wait, and read them again, r5 last right before the exit; the register scrub and clear test flips bits in them in between, so scrubs of one CTA's rows may still be queued when the next CTA is placed on the same rows.
    add r7, r5, 1
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    stg [r3], r7
    s2r r8, ctaid
    bra.z r8, reader, done
    movi r4, 4
settle:
    sub r4, r4, 1
    bra.nz r4, settle, check
check:
    or r10, r5, r9
    or r10, r10, r13
    or r10, r10, r17
    or r10, r10, r21
    or r10, r10, r25
    or r10, r10, r29
    stg [r3 + 0x800], r10
    mullo r5, r1, 0x9e3779b9
    xor r9, r5, 0x11111111
    xor r13, r5, 0x22222222
    xor r17, r5, 0x33333333
    xor r21, r5, 0x44444444
    xor r25, r5, 0x55555555
    xor r29, r5, 0x66666666
    movi r4, 4
wait:
    sub r4, r4, 1
    bra.nz r4, wait, last
last:
    add r11, r29, r25
    add r12, r21, r17
    add r14, r13, r9
    add r6, r5, r7
done:
    exit
reader:
    movi r4, 150
    mullo r13, r1, 0x01000193
    xor r14, r13, 0x5bd1e995
    xor r15, r13, 0xc2b2ae35
    xor r16, r13, 0x27d4eb2f
    xor r17, r13, 0x165667b1
    xor r18, r13, 0x85ebca6b
    xor r19, r13, 0x9e3779b9
    xor r20, r13, 0x7f4a7c15
spin:
    sad r9, r13, r17, r9
    sad r10, r14, r18, r10
    sad r11, r15, r19, r11
    sad r12, r16, r20, r12
    sad r9, r13, r17, r9
    sad r10, r14, r18, r10
    sad r11, r15, r19, r11
    sad r12, r16, r20, r12
    sub r4, r4, 1
    bra.nz r4, spin, spun
spun:
    bra done, done
