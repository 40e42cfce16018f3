# threads=128 regs=16 gang=1 smem=2048 ctas=2
# Shared stores and loads: own word, broadcast of one word, bank-conflicting strides, and exchange between warps across barriers; the top word of the allocation is used.
    s2r r1, tid
    s2r r2, ctaid
    shl r3, r1, 2
    mullo r4, r1, 0x2545f491
    add r4, r4, r2

    sts [r3], r4
    lds r5, [r3]
    bar

    # neighbour in another warp
    add r6, r1, 40
    and r6, r6, 127
    shl r6, r6, 2
    lds r7, [r6]

    # broadcast
    lds r8, [r0 + 12]

    # 32-word stride hits one bank
    and r9, r1, 15
    shl r9, r9, 7
    lds r10, [r9]
    bar

    # second half of the allocation, up to its last word
    sts [r3 + 512], r7
    bar
    movi r11, 2044
    lds r12, [r11]
    sub r13, r11, r3
    lds r14, [r13 - 1024]
    lds r15, [r3 - 0]
    exit
