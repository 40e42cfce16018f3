# threads=32 regs=16 gang=1 smem=65536 ctas=2 error=0x1080:0x80:2:f
# Warp 0 of CTA 0 jumps to the second code line, whose fill is slow and fails, and warp 1 reads a planted double-bit error in r9 meanwhile; CTA 1 needs the shared memory of CTA 0, takes a slot in every slice and never leaves the first line.
    s2r r1, tid
    s2r r2, ctaid
    shr r5, r1, 3
    movi r9, 0x3f800000
    bra.nz r2, other, done
    bra.nz r5, killer, done
    bra far, done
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
    nop
    nop
far:
    add r7, r1, 1
    bra done, done
