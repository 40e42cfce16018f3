# threads=128 regs=24 gang=4 smem=0 ctas=1
# Shuffles in a joined gang of four (32 lanes), then inside lone members while a non-uniform branch has split the gang, then again after the gang re-joins.
    s2r r1, tid
    mullo r2, r1, 0x9e3779b9
    xor r2, r2, r1

    shfl.idx r3, r2, 31
    shfl.up r4, r2, 24
    shfl.down r5, r2, 17
    shfl.xor r6, r2, 16
    shfl.xor r7, r2, 31
    shfl.idx r8, r2, 32

    # members 1 and 3 take the branch, so the gang splits
    shr r9, r1, 3
    and r9, r9, 1
    bra.nz r9, odd_member, rejoin
    shfl.down r10, r2, 8
    shfl.xor r11, r2, 3
    bra rejoin, rejoin
odd_member:
    shfl.up r10, r2, 8
    shfl.idx r11, r2, 6
rejoin:
    shfl.down r12, r10, 8
    shfl.xor r13, r11, 20
    exit
