# threads=128 regs=16 gang=4 smem=0 ctas=2
# A non-uniform ganged branch after which member 2 exits whole and member 1 loses half its threads; the other members re-join without them, and a later gang shuffle reads the missing lanes as inactive.
    s2r r1, tid
    s2r r2, ctaid
    mullo r3, r1, 0x27d4eb2d
    add r3, r3, r2
    shr r4, r1, 3
    and r4, r4, 3
    seteq r5, r4, 2
    bra.nz r5, leave, rejoin
    seteq r6, r4, 1
    and r7, r1, 1
    and r6, r6, r7
    bra.nz r6, leave, inner_join
    add r3, r3, 7
inner_join:
    bra rejoin, rejoin
leave:
    exit
rejoin:
    shfl.xor r8, r3, 16
    shfl.idx r9, r3, 20
    shfl.down r10, r3, 8
    exit
