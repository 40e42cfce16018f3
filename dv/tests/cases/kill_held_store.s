# threads=24 regs=16 gang=1 smem=0 ctas=2
# In CTA 0, warp 0 misses on a line, warp 1 stores to it and is held behind that read, and warp 2 then reads a planted double-bit error in r9; CTA 1 later loads another word of the line.
    s2r r1, tid
    s2r r2, ctaid
    movi r4, 0x100100
    shr r5, r1, 3
    movi r9, 0x3f800000
    bra.nz r2, reader, done
    bra.nz r5, store_or_kill, done
    ldg r7, [r4]
    bra done, done
store_or_kill:
    sub r6, r5, 1
    bra.nz r6, killer, done
    add r8, r1, 77
    add r8, r8, r5
    stg [r4 + 4], r8
    bra done, done
killer:
    movi r11, 40
spin:
    sub r11, r11, 1
    bra.nz r11, spin, spun
spun:
    fadd r10, r9, r9
    bra done, done
reader:
    movi r11, 2
wait:
    sub r11, r11, 1
    bra.nz r11, wait, waited
waited:
    ldg r7, [r4 + 8]
    add r7, r7, r1
done:
    exit
