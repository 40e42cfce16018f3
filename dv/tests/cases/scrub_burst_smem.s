# threads=256 regs=16 gang=4 smem=4096 ctas=1
# Every thread stores four shared words, one in each KB, passes a barrier and a wait loop, loads each of them once, and runs a tail loop that keeps every warp resident; the shared scrub burst test flips a bit in every word of one bank during the wait.
    s2r r1, tid
    s2r r2, param
    shl r3, r1, 2
    mullo r4, r1, 0x9e3779b9
    xor r5, r4, 0x5bd1e995
    xor r6, r4, 0xc2b2ae35
    xor r7, r4, 0x27d4eb2f
    sts [r3], r4
    sts [r3 + 1024], r5
    sts [r3 + 2048], r6
    sts [r3 + 3072], r7
    bar
    movi r8, 100
wait:
    sub r8, r8, 1
    bra.nz r8, wait, go
go:
    lds r9, [r3]
    lds r10, [r3 + 1024]
    lds r11, [r3 + 2048]
    lds r12, [r3 + 3072]
    movi r13, 200
tail:
    sub r13, r13, 1
    bra.nz r13, tail, done
done:
    xor r14, r9, r12
    shl r15, r1, 2
    add r15, r15, r2
    stg [r15], r14
    exit
