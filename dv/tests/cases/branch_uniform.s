# threads=64 regs=16 gang=4 smem=0 ctas=3
# Uniform branches: always-taken jumps forward and back, a condition uniform over the CTA (ctaid) that keeps the gang joined, and one uniform per narrow warp that splits the gang without splitting any warp.
    s2r r1, tid
    s2r r2, ctaid
    movi r3, 0
    bra start, start
skipped:
    movi r3, 0xbad
    exit
start:
    add r3, r3, 1

    # ctaid decides for the whole gang
    bra.z r2, cta_zero, after_cta
    add r4, r2, 100
    bra.nz r4, after_cta, after_cta
cta_zero:
    movi r4, 7
after_cta:

    # warp-uniform condition
    shr r5, r1, 3
    and r6, r5, 2
    bra.z r6, low_pair, after_warp
    mullo r7, r5, 3
    shfl.xor r8, r1, 9
    bra after_warp, after_warp
low_pair:
    mullo r7, r5, 5
    shfl.xor r8, r1, 9
after_warp:
    shfl.xor r9, r1, 9
    add r10, r7, r4
    bra.nz r0, skipped, done
done:
    exit
