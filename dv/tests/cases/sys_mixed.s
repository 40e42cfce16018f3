# threads=64 regs=8 gang=1 smem=256 ctas=4
# Runs with any thread count, register count and gang size given 4 bytes of shared memory per thread; the mixed-CTA test varies all of them.
    s2r r1, tid
    s2r r2, ntid
    s2r r3, ctaid
    mullo r4, r1, 0x9e3779b1
    add r4, r4, r3
    shl r5, r1, 2
    sts [r5], r4
    bar

    # the next thread's word, the last thread wrapping to thread 0
    add r6, r1, 1
    setlt r7, r6, r2
    mullo r6, r6, r7
    shl r6, r6, 2
    lds r6, [r6]
    xor r6, r6, r4
    s2r r7, param
    add r7, r7, r5
    stg [r7], r6
    exit
