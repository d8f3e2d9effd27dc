; Back-to-back producers of mixed latency, each consumer at exactly the latency

    movi r1, 0x1000 || movi r2, 0x2001
    csrw VA_ADDR1, r1 || movhi r2, 0x3003
    movi r3, 0x100
    vld.w v1, [va0+0] || vmov.w v2, r2
    vld.w v3, [va0+64]
    vmov.w v11, r0
    nop
    nop
    nop

; each consumer issues exactly its producer's latency later
    valu.add.w v8, v1, v2 || vcmp.gt.h vp2, v1, v2
    valu.adds.h v9, v3, v2 || vcmac.zero acc1, v1, v2
    vcmac acc1, v3, v2
    nop
    (vp2) valu.sub.h v11, v8, v1
    vmulq.h v10, v8, v9
    vacc.rd v12, acc1, 4 || (vp2) vsel v14, v1, v3
    nop
    vred.or r9, v11
    vcmul v13, v10, v11
    vmov.s r5, v12, 3 || vred.max r7, v14
    nop
    nop
    vred.add r6, v13 || valu.xor.w v15, v13, v14

; SRF results feed scalar and vector consumers at latency 4
    vmov.w v16, r5 || add r10, r5, r9
    sub r11, r7, r9 || vadd.w v17, v14, r7
    nop
    vred.min r8, v15 || xor r13, r6, r10
    nop
    nop
    nop
    sub r12, r8, r11 || vmov.w v18, r8
    stw r10, [r3+0]
    stw r11, [r3+4]
    stw r12, [r3+8]
    stw r13, [r3+12] || vst.w [va1]+, v16

; VAGU update at 1 and a store seen by a load at 3
    vst.w [va1]+, v17 || vaadd va2, 0x40
    vld.w v19, [va2+0]
    vst.w [va1]+, v18
    nop
    nop
    vld.w v20, [va1-64]
    vst.w [va1]+, v8
    vst.w [va1]+, v9
    vst.w [va1]+, v10
    vst.w [va1]+, v11
    vst.w [va1]+, v12
    vst.w [va1]+, v13
    vst.w [va1]+, v14
    vst.w [va1]+, v15
    vst.w [va1]+, v19
    vst.w [va1]+, v20
    halt

.check 0x10100 16
.check 0x41000 832

.data 0x40000
    .half 1000, -2000, 0x7fff, 0x8000, 300, 400, -5, 6, 0x4000, 0x4000, -32767, 12, 99, -99, 7, 8
    .half 0x1234, 0x4321, -1, 1, 0x7000, 0x7000, 0x9000, 0x9000, 5, 5, 6, 6, 7, 7, 8, 8
.data 0x40040
    .half 0x7fff, 0x7fff, 1, 2, 3, 4, -5, -6, 7, 8, 9, 10, 11, 12, 13, 14
    .half 15, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27, 28, 29, 30
