# threads=32 regs=12 gang=2 smem=256 ctas=3 expect=fault
# Misaligned accesses by one lane of the second gang: LDG by thread 19 in CTA 0, STG by threads 21 and 27 in CTA 1 (no lane may write), LDS by thread 30 in CTA 2; the whole gang halts and the first gang finishes.
    s2r r1, tid
    s2r r2, ctaid
    s2r r3, param
    shl r4, r1, 2
    add r5, r4, r3
    mullo r6, r1, 0x01000193
    shr r7, r1, 4
    bra.nz r7, second_gang, done
    stg [r5], r6
    exit

second_gang:
    add r6, r6, 1
    bra.z r2, load_case, done
    sub r7, r2, 1
    bra.z r7, store_case, done

    # LDS, thread 30 misaligned
    seteq r8, r1, 30
    add r4, r4, r8
    lds r6, [r4]
    exit
load_case:
    seteq r8, r1, 19
    shl r8, r8, 1
    add r5, r5, r8
    ldg r6, [r5]
    exit
store_case:
    seteq r8, r1, 21
    seteq r7, r1, 27
    or r8, r8, r7
    add r5, r5, r8
    stg [r5 + 0x200], r6
    exit
done:
    exit
