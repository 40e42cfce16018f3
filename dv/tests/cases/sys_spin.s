# threads=64 regs=8 gang=1 smem=0 ctas=1
# Fixed countdown loop, then one store per thread; the placement and launch tests give it their own descriptors.
    s2r r1, tid
    s2r r2, param
    movi r3, 150
    movi r4, 0
spin:
    add r4, r4, r1
    sub r3, r3, 1
    bra.nz r3, spin, done
done:
    shl r5, r1, 2
    add r5, r5, r2
    stg [r5], r4
    exit
