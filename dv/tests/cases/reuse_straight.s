# threads=24 regs=16 gang=1 smem=0 ctas=2
# Short CTA of the slot reuse test: straight INT, byte-SIMD, FP32 and shuffle code after storing ctaid * 2048 + tid. Two registers that nothing wrote read zero in newly placed rows.
    s2r r1, tid
    s2r r2, ctaid
    s2r r3, param
    shl r4, r1, 2
    add r4, r4, r3
    shl r5, r2, 11
    or r5, r5, r1
    stg [r4], r5

    or r5, r14, r15
    mullo r6, r1, 0x9e3779b1
    xor r6, r6, r2
    sad r7, r6, r2, r5
    avg r8, r6, r1
    i2f r9, r6
    ffma r10, r9, r9, r9
    mulhi r11, r6, r2
    shfl.xor r13, r6, 9
    add r12, r7, r8
    xor r12, r12, r11
    add r12, r12, r13
    xor r12, r12, r10
    stg [r4 + 0x2000], r12

    # a short loop right before the exit, with no memory access to wait for
    and r14, r1, 1
    add r14, r14, 1
tail:
    mullo r12, r12, 0x01000193
    add r12, r12, r14
    sub r14, r14, 1
    bra.nz r14, tail, end
end:
    exit
