# threads=24 regs=8 gang=1 smem=0 ctas=3 expect=fault
# Invalid encodings reached by narrow warp 1 only: opcode 0x7f in CTA 0, branch condition 3 in CTA 1, S2R register 4 in CTA 2; warps 0 and 2 finish normally.
    s2r r1, tid
    s2r r2, ctaid
    s2r r3, param
    mullo r4, r1, 77
    shr r5, r1, 3
    seteq r6, r5, 1
    bra.nz r6, bad, good
good:
    shl r7, r1, 2
    add r7, r7, r3
    stg [r7], r4
    exit

bad:
    add r4, r4, 1
    bra.z r2, bad_opcode, good
    sub r6, r2, 1
    bra.z r6, bad_condition, good
    .word64 0x1a14000000000004      # s2r r5, 4
    exit
bad_opcode:
    .word64 0x7f00000000000000
    exit
bad_condition:
    .word64 0x60000c0000010001      # bra with condition 3
    exit
