# threads=16 regs=8 gang=1 smem=0 ctas=2 expect=fault error=0x1080:0x80:2:f
# Threads 0 to 10 exit, and in CTA 1 threads 11 and 12 wait at the reconvergence PC while the others branch into the second code line, whose fill returns SLVERR. The record names the lowest active lane.
    s2r r1, tid
    s2r r2, ctaid
    setlt r3, r1, 11
    bra.nz r3, leave, stay
stay:
    setlt r4, r1, 13
    and r4, r4, r2
    seteq r5, r4, 0
    bra.nz r5, second_line, join
join:
    add r6, r1, 1
    exit
leave:
    exit
    nop
    nop
    nop
    nop
    nop
second_line:
    add r6, r1, 2
    exit
