# threads=16 regs=8 gang=1 smem=0 ctas=2 expect=fault
# Threads 0 to 10 exit, and in CTA 1 threads 11 and 12 wait at the reconvergence PC while the others reach an invalid opcode. The record names the lowest active lane.
    s2r r1, tid
    s2r r2, ctaid
    setlt r3, r1, 11
    bra.nz r3, leave, stay
stay:
    setlt r4, r1, 13
    and r4, r4, r2
    seteq r5, r4, 0
    bra.nz r5, bad, join
join:
    add r6, r1, 1
    exit
leave:
    exit
bad:
    .word64 0x7f00000000000000
    exit
