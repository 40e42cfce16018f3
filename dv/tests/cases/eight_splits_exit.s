# threads=8 regs=16 gang=1 smem=0 ctas=1 merge=both
# A narrow warp breaks into eight single-thread splits that each run to their own exit, so the merge entries drain through exits alone.
    s2r r1, tid
    and r2, r1, 1
    and r3, r1, 2
    and r4, r1, 4
    mullo r5, r1, 11

    bra.nz r2, b1, never
    bra.nz r3, b01, never
    bra.nz r4, p100, never
    add r5, r5, 1
    exit
p100:
    add r5, r5, 2
    exit
b01:
    bra.nz r4, p110, never
    add r5, r5, 3
    exit
p110:
    add r5, r5, 4
    exit
b1:
    bra.nz r3, b11, never
    bra.nz r4, p101, never
    add r5, r5, 5
    exit
p101:
    add r5, r5, 6
    exit
b11:
    bra.nz r4, p111, never
    add r5, r5, 7
    exit
p111:
    add r5, r5, 8
    exit
never:
    exit
