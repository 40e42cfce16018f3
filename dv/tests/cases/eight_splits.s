# threads=16 regs=16 gang=1 smem=0 ctas=1 merge=both
# A binary tree of branches on tid bits puts every thread of a narrow warp in its own split, and all eight meet at the common exit, where three nested merge entries share one reconvergence PC.
    s2r r1, tid
    and r2, r1, 1
    and r3, r1, 2
    and r4, r1, 4
    movi r5, 0

    bra.nz r2, b1, done
    bra.nz r3, b01, done
    bra.nz r4, p100, done
    movi r5, 0x10
    bra done, done
p100:
    movi r5, 0x11
    bra done, done
b01:
    bra.nz r4, p110, done
    movi r5, 0x12
    bra done, done
p110:
    movi r5, 0x13
    bra done, done
b1:
    bra.nz r3, b11, done
    bra.nz r4, p101, done
    movi r5, 0x14
    bra done, done
p101:
    movi r5, 0x15
    bra done, done
b11:
    bra.nz r4, p111, done
    movi r5, 0x16
    bra done, done
p111:
    movi r5, 0x17
done:
    shfl.xor r6, r5, 7
    exit
