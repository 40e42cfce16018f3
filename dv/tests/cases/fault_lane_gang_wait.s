# threads=32 regs=8 gang=4 smem=0 ctas=2 expect=fault error=0x1080:0x80:2:f
# All threads but the last five wait at the join of a branch that splits the gang, so the last member goes on alone with lanes 3 to 7 and fetches a line whose fill fails (CTA 0) or reaches an invalid encoding (CTA 1).
    s2r r1, tid
    s2r r2, ctaid
    s2r r3, ntid
    sub r3, r3, 5
    setltu r4, r1, r3
    bra.nz r4, join, join
    bra.nz r2, bad, join
    bra far, far
bad:
    .word64 0x7f00000000000000
    bra join, join
join:
    exit
    nop
    nop
    nop
    nop
    nop

    # second line, whose fill fails
far:
    add r7, r1, 1
    bra join, join
