# threads=128 regs=12 gang=4 smem=0 ctas=2
# Member 2 of each gang exits whole, and the other members re-join and run eight trips of a loop whose uniform ganged branch still takes an event credit in the exited member's slice.
    s2r r1, tid
    s2r r2, ctaid
    add r3, r1, r2
    shr r4, r1, 3
    and r4, r4, 3
    seteq r5, r4, 2
    bra.nz r5, leave, rejoin
    bra rejoin, rejoin
leave:
    exit
rejoin:
    movi r6, 8
loop:
    add r3, r3, r6
    mullo r3, r3, 3
    sub r6, r6, 1
    bra.nz r6, loop, done
done:
    shfl.xor r8, r3, 16
    exit
