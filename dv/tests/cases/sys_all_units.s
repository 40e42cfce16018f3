# threads=32 regs=16 gang=2 smem=256 ctas=2
# A short pass through every unit in gangs of two (INT, FMA and SFU work, a divergent branch, shared data across a barrier, global stores and loads), with every result stored to memory, for the gate-level run.
    s2r r1, tid
    s2r r2, param
    s2r r3, ctaid
    shl r4, r1, 2
    add r5, r4, r2              # own word

    # integer work through a global store and load
    mullo r6, r1, 0x9e3779b9
    xor r6, r6, r3
    stg [r5], r6
    ldg r7, [r5]
    add r7, r7, 0x1234

    # FMA and SFU
    i2f r8, r1
    movi r9, 0x3fc00000
    ffma r10, r8, r9, r9
    rcp r11, r10

    # odd threads only
    and r12, r1, 1
    bra.z r12, join, join
    ex2 r11, r8
    sub r7, r7, r1
join:

    # neighbour in the other gang through shared memory
    sts [r4], r7
    bar
    add r13, r1, 12
    and r13, r13, 31
    shl r13, r13, 2
    lds r14, [r13]

    stg [r5 + 0x100], r7
    stg [r5 + 0x200], r10
    stg [r5 + 0x300], r11
    stg [r5 + 0x400], r14
    exit
