# threads=16 regs=16 gang=1 smem=0 ctas=2 error=0x100100:0x80:2:w
# In CTA 0, warp 0 stores to a line that answers SLVERR late, and warp 1 reads a planted double-bit error in r9 while that write is open; CTA 1 does not store.
    s2r r1, tid
    s2r r2, ctaid
    movi r4, 0x100100
    shr r5, r1, 3
    movi r9, 0x3f800000
    bra.nz r2, other, done
    bra.nz r5, killer, done
    add r8, r1, 77
    stg [r4 + 4], r8
    bra done, done
killer:
    movi r11, 20
spin:
    sub r11, r11, 1
    bra.nz r11, spin, spun
spun:
    fadd r10, r9, r9
    bra done, done
other:
    add r7, r1, 5
done:
    exit
