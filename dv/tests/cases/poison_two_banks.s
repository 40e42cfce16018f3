# threads=32 regs=16 gang=1 smem=0 ctas=2
# An FFMA reads r5 and r6 from two banks while a load fills r11 in a third; the two-bank tests plant a double-bit error in each source of CTA 0 before the load returns.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    movi r5, 0x3f800000
    movi r6, 0x40000000
    ldg r11, [r3 + 0x1000]
    ffma r8, r5, r6, r11
    stg [r3], r8
    exit
