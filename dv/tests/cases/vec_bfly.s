; Butterflies with -j and both scale registers, sticky magnitude and vbfp

    movi r1, 0x1000 || movi r2, 1
    csrw VA_ADDR1, r1 || movi r3, 2
    csrw SC0, r2 || movi r4, 0x100
    csrw SC1, r3 || movi r10, 3
    vld.w v2, [va0+0]
    vld.w v3, [va0+64]
    vld.w v4, [va0+128]
    vld.w v5, [va0+192]
    vbfp.clr || movi r14, 0x10
    movhi r14, 0x10
    vmov.w v6, r14
    vmov.w v26, r0 || vmov.w v27, r0
    vbfly v8, v2, v3 || vbfly.j v10, v2, v3
    vbfly.sc0 v12, v2, v3 || vbfly.sc1.j v14, v2, v3
    vcbfly v16, v2, v4 || vcbfly.j v18, v2, v4
    vcbfly.sc0 v20, v2, v5 || vcbfly.sc1.j v22, v2, v5
    vst.w [va1]+, v8
    vst.w [va1]+, v9
    vst.w [va1]+, v10
    vst.w [va1]+, v11
    vst.w [va1]+, v12
    vst.w [va1]+, v13
    vst.w [va1]+, v14
    vst.w [va1]+, v15
    vst.w [va1]+, v16
    vst.w [va1]+, v17
    vst.w [va1]+, v18
    vst.w [va1]+, v19
    vst.w [va1]+, v20
    vst.w [va1]+, v21
    vst.w [va1]+, v22
    vst.w [va1]+, v23

; full-scale outputs give SC0 = 2
    vbfp.red0
    nop
    nop
    nop
    nop
    csrr r5, SC0
    csrr r6, BEXP
    stw r5, [r4+0]
    stw r6, [r4+4]

; small magnitudes only, with the butterfly in the vbfp packet
    csrw SC0, r0
    nop
    nop
    nop
    vbfly v24, v6, v6 || vbfp.red1
    nop
    nop
    nop
    nop
    csrr r7, SC1
    csrr r8, BEXP
    stw r7, [r4+8]
    stw r8, [r4+12]

; a predicated butterfly counts only the parts it writes
    vcmp.lt.w vp1, v2, v3
    nop
    nop
    nop
    (vp1) vbfly.sc0 v26, v2, v3
    nop
    nop
    nop
    vbfp.red0
    nop
    nop
    nop
    nop
    csrr r9, SC0 || vst.w [va1]+, v24
    csrr r11, BEXP || vst.w [va1]+, v26
    stw r9, [r4+16]
    stw r11, [r4+20] || vst.w [va1]+, v27

; cleared sticky gives a zero scale
    csrw BEXP, r10 || vbfp.clr
    nop
    nop
    nop
    vbfp.red1
    nop
    nop
    nop
    nop
    csrr r12, SC1
    csrr r13, BEXP
    stw r12, [r4+24]
    stw r13, [r4+28]
    halt

.check 0x10100 32
.check 0x41000 1216

.data 0x40000
    .half 0x7fff, 0x7fff, 0x8000, 0x8000, 0x7fff, 0x8000, 0, 0
    .half 100, -100, 0x4000, 0xc000, 1, -1, 12345, -12345
    .half 0x8000, 0x7fff, 3, 5, -7, 9, 0x2000, 0x6000
    .half 0x7ffe, 0x8001, 0x1234, 0x4321, -300, 301, 0x7fff, 0x7fff
.data 0x40040
    .half 0x7fff, 0x7fff, 0x8000, 0x8000, 0x8000, 0x7fff, 0x8000, 0x8000
    .half 99, 101, 0x4000, 0x4000, 1, 1, -12345, 12345
    .half 0x7fff, 0x8000, -3, -5, 7, -9, 0x6000, 0x2000
    .half 0x0001, 0x0001, 0x4321, 0x1234, 300, -301, 0x8000, 0x7fff
.data 0x40080
    .half 0x7fff, 0, 0x5a82, 0xa57e, 0, 0x8000, 0x8000, 0
    .half 0x7fff, 0x7fff, 0x8000, 0x8000, 0x30fc, 0x7642, 0x7642, 0x30fc
    .half 0x7fff, 0, 0x5a82, 0x5a82, 0, 0x7fff, 0xa57e, 0x5a82
    .half 0x1000, 0xf000, 0x8000, 0x7fff, 0x2000, 0x2000, 0x7fff, 0x8000
.data 0x400c0
    .half 0x8000, 0x8000, 0x7fff, 0x8000, 0x4000, 0x4000, 1, 0
    .half 0x7fff, 0x7fff, 0, 0x7fff, 0x5a82, 0xa57e, 0x8000, 0
    .half 2, 3, 4, 5, 6, 7, 8, 9
    .half 0xc000, 0x4000, 0x7fff, 0x7fff, 0x8000, 0x8000, 0x1111, 0x2222
