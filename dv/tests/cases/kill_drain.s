# threads=512 regs=64 gang=1 smem=65536 ctas=2
# Each warp reads its shared word before writing it and issues a reciprocal and an FMA just ahead of the FMA that reads r5, while other warps have loads in flight; CTA 1 fits only on the rows and shared memory of CTA 0.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    shl r10, r1, 2
    i2f r7, r1
    movi r4, 6
    movi r5, 0x3fc00000
loop:
    ldg r6, [r3]
    lds r9, [r10]
    rcp r8, r7
    ffma r11, r7, r7, r6
    ffma r7, r5, r7, r6
    add r9, r9, r8
    add r9, r9, r11
    sts [r10], r9
    sub r4, r4, 1
    bra.nz r4, loop, done
done:
    stg [r3 + 0x4000], r7
    stg [r3 + 0x8000], r9
    exit
