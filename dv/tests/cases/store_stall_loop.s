# threads=128 regs=12 gang=1 smem=0 ctas=3
# Scattered stores, each lane to a line of its own in six rounds, and after the first exit an FMA loop with a branch per iteration and no memory access; the store-stall test starts CTAs 1 and 2 at the loop, with 64 threads each.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 7
    add r3, r3, r2
    movi r4, 6
stores:
    add r5, r4, r1
    stg [r3], r5
    add r3, r3, 4
    sub r4, r4, 1
    bra.nz r4, stores, stores_done
stores_done:
    exit

    s2r r1, tid
    s2r r2, ctaid
    add r3, r1, r2
    i2f r3, r3
    movi r4, 0x3f800000
    movi r5, 0x3f000000
    movi r7, 0
    movi r6, 32
loop:
    ffma r3, r3, r5, r4
    ffma r7, r3, r3, r7
    sub r6, r6, 1
    bra.nz r6, loop, loop_done
loop_done:
    fadd r8, r7, r3
    exit
