# threads=64 regs=8 gang=4 smem=0 ctas=1 expect=fault error=0x100400:0x80:2:w
# A ganged store whose pieces straddle an error line: threads 0 to 15 write line 0x100380, threads 16 to 31 hit SLVERR in line 0x100400, so the first gang halts with its good line written while the second gang runs on.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    mullo r4, r1, 0x01000193
    setltu r5, r1, 32
    bra.z r5, second_gang, done

    add r6, r3, r2
    stg [r6 + 0x3c0], r4
    add r4, r4, 1
    exit

second_gang:
    add r6, r3, r2
    stg [r6 + 0x1000], r4
    ldg r7, [r6 + 0x1000]
    add r7, r7, 5
done:
    exit
