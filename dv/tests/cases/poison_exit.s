# threads=8 regs=16 gang=1 smem=65536 ctas=2
# The last ALU instruction before the exit reads r5; the poison tests plant a double-bit error in r5, and CTA 1 needs the shared memory of CTA 0.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    add r5, r1, 9
    ldg r6, [r3 + 0x1000]
    add r7, r5, r6
    exit
