# threads=16 regs=8 gang=1 smem=0 ctas=2 expect=fault error=0x1080:0x80:2:f
# Lanes 0 to 2 of both narrow warps exit, then the others fetch a line whose fill fails (CTA 0) or reach an invalid encoding (CTA 1). Warp 1 loops 100 times first, so that warp 0 faults first and the first error does not depend on timing.
    s2r r1, tid
    s2r r2, ctaid
    and r3, r1, 7
    setltu r4, r3, 3
    bra.nz r4, leave, stay
stay:
    shr r5, r1, 3
    mullo r5, r5, 100
    bra.z r5, go, go
wait:
    add r6, r6, r5
    sub r5, r5, 1
    bra.nz r5, wait, go
go:
    bra.nz r2, bad, fetch
fetch:
    bra far, far
bad:
    .word64 0x7f00000000000000
    exit
leave:
    exit

    # second line, whose fill fails
far:
    add r7, r1, 1
    exit
