# threads=64 regs=16 gang=2 smem=0 ctas=2 merge=both
# A uniform counted loop, a loop with per-thread trip counts that exits divergently, and a nested loop whose inner count depends on the outer index.
    s2r r1, tid
    s2r r2, ctaid

    # uniform loop, 10 trips
    movi r3, 10
    movi r4, 0
uniform:
    add r4, r4, r3
    sub r3, r3, 1
    bra.nz r3, uniform, uniform_done
uniform_done:

    # per-thread trips: tid % 16 + ctaid
    and r6, r1, 15
    add r6, r6, r2
    movi r7, 1
varying:
    mullo r7, r7, 3
    add r7, r7, r6
    sub r6, r6, 1
    setlt r8, r0, r6
    bra.nz r8, varying, varying_done
varying_done:

    # nested, inner trips = outer index
    and r9, r1, 7
    add r9, r9, 1
    movi r10, 0
outer:
    add r11, r9, 0
inner:
    add r10, r10, r11
    sub r11, r11, 1
    bra.nz r11, inner, inner_done
inner_done:
    sub r9, r9, 1
    bra.nz r9, outer, outer_done
outer_done:
    add r12, r4, r7
    add r12, r12, r10
    exit
