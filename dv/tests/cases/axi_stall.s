# threads=64 regs=12 gang=1 smem=0 ctas=2
# Loads of lines no store reaches, then stores of running sums, each lane on a line of its own, in four rounds; the AXI stall tests hold AWREADY or ARREADY low in the middle of it.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 7
    add r3, r3, r2
    movi r4, 4
    movi r6, 0
rounds:
    ldg r5, [r3 + 0x2000]
    add r6, r6, r5
    add r6, r6, r4
    stg [r3], r6
    add r3, r3, 4
    sub r4, r4, 1
    bra.nz r4, rounds, rounds_done
rounds_done:
    mullo r7, r6, 3
    exit
