# threads=16 regs=8 gang=1 smem=0 ctas=1 expect=fault error=0x1080:0x80:2:f
# An instruction fill error: narrow warp 1 branches into the second code line, whose fill returns SLVERR, while warp 0 stays within the first line.
    s2r r1, tid
    mullo r2, r1, 3
    shr r3, r1, 3
    bra.nz r3, second_line, done
    add r2, r2, 1
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
done:
    exit
second_line:
    add r2, r2, 2
    exit
