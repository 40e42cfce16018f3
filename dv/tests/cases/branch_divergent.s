# threads=48 regs=16 gang=1 smem=0 ctas=2
# Divergent if and if-else inside narrow warps, an empty taken path, a branch whose target is its reconvergence PC, and all lanes taking one side.
    s2r r1, tid
    s2r r2, ctaid
    add r3, r1, r2

    # if-else on odd threads
    and r4, r3, 1
    bra.nz r4, odd, join1
    mullo r5, r3, 3
    add r6, r5, 1
    bra join1, join1
odd:
    mullo r5, r3, 7
    sub r6, r5, 2
join1:
    add r7, r5, r6

    # if without else, target is the join
    and r8, r3, 6
    bra.z r8, join2, join2
    add r7, r7, 1000
    xor r9, r7, r8
join2:

    # every lane agrees
    setlt r10, r1, 1024
    bra.nz r10, all_taken, join3
    movi r7, 0xbad
all_taken:
join3:
    add r11, r7, r9
    exit
