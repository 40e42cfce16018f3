# threads=1024 regs=16 gang=4 smem=0 ctas=2
# The FADD that reads r5 comes a few instructions into the kernel, so a planted error in gang 0 is read while later gangs are still being placed; CTA 1 needs the slots of CTA 0.
    s2r r1, tid
    s2r r2, param
    movi r5, 0x3f800000
    shl r3, r1, 2
    add r3, r3, r2
    i2f r4, r1
    xor r6, r1, 5
    add r7, r1, 3
    or r8, r1, 4
    sub r9, r1, 2
    fadd r10, r5, r4
    stg [r3], r10
    add r11, r6, r7
    stg [r3 + 0x1000], r11
    exit
