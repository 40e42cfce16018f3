# threads=128 regs=16 gang=1 smem=0 ctas=2
# Registers set once at the start, then a long loop that reads r5 in every iteration and a store at the end; the scrub test flips a bit of r5 and quiesces while the loop runs.
    s2r r1, tid
    s2r r2, param
    mullo r5, r1, 0x9e3779b9
    add r6, r5, r1
    xor r7, r6, 0x5a5a
    shl r8, r1, 2
    add r8, r8, r2
    movi r9, 120
    movi r10, 0
spin:
    add r10, r10, r5
    xor r11, r10, r6
    add r10, r11, r7
    sub r9, r9, 1
    bra.nz r9, spin, spin_done
spin_done:
    stg [r8], r10
    exit
