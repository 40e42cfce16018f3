# threads=16 regs=12 gang=1 smem=1024 ctas=2 expect=fault
# Shared addresses out of the CTA's range in narrow warp 1: LDS at exactly the allocation size by thread 12 in CTA 0, STS wrapping below zero by thread 9 in CTA 1; warp 0 passes a barrier on the halt and sees no store.
    s2r r1, tid
    s2r r2, ctaid
    shl r3, r1, 2
    mullo r4, r1, 0x01000193
    shr r5, r1, 3
    bra.z r5, first_warp, done

    bra.nz r2, store_case, done
    seteq r6, r1, 12
    mullo r6, r6, 972
    add r6, r6, r3
    lds r7, [r6 + 4]
    exit
store_case:
    setne r6, r1, 9
    mullo r6, r6, r3
    sts [r6 - 4], r4
    exit

first_warp:
    sts [r3 + 512], r4
    bar
    lds r7, [r3 + 32]
    lds r8, [r3 + 28]
done:
    exit
