# threads=16 regs=8 gang=1 smem=0 ctas=1 expect=fault error=0x100800:0x80:3:r
# A load in narrow warp 1 with lanes 12 to 15 in a DECERR line: the warp halts with no register written by the load, and warp 0 reads the line before it without error.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    add r3, r3, r2
    movi r4, 0x55
    shr r5, r1, 3
    bra.z r5, done, done

    ldg r4, [r3 + 0x7d0]
    add r4, r4, 1
done:
    ldg r6, [r3 + 0x780]
    exit
