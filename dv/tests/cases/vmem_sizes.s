; Every access size at every grain, with and without a predicate

    movi r1, 0x1000 || movi r2, 0x5a5a
    movhi r2, 0xa5a5 || movi r3, 0x2000
    csrw VA_ADDR1, r1
    csrw VA_ADDR2, r3
    vld.b v1, [va0+0]
    vld.w v2, [va0+64]
    vmov.w v4, r0 || vmov.w v8, r2
    vmov.w v9, r2 || vmov.w v10, r2
    vmov.w v11, r2 || vmov.w v12, r2
    vmov.w v13, r2 || vmov.w v14, r2
    vmov.w v15, r2 || vmov.w v16, r2
    vmov.w v17, r2 || vmov.w v18, r2
    vmov.w v19, r2 || vmov.w v20, r2
    vmov.w v21, r2 || vmov.w v22, r2
    vmov.w v23, r2
    vcmp.ne.b vp1, v1, v4

; loads
    vld.64.b v8, [va0+67]
    vld.32.h v9, [va0+70]
    vld.16.w v10, [va0+73]
    vld.4.b v11, [va0+76]
    (vp1) vld.64.b v12, [va0+65]
    (vp1) vld.64.h v13, [va0+66]
    (vp1) vld.64.w v14, [va0+67]
    (vp1) vld.32.b v15, [va0+68]
    (vp1) vld.32.h v16, [va0+69]
    (vp1) vld.32.w v17, [va0+70]
    (vp1) vld.16.b v18, [va0+71]
    (vp1) vld.16.h v19, [va0+72]
    (vp1) vld.16.w v20, [va0+73]
    (vp1) vld.4.b v21, [va0+74]
    (vp1) vld.4.h v22, [va0+75]
    (vp1) vld.4.w v23, [va0+127]
    nop
    nop
    nop
    nop
    nop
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

; stores, one row of 128 bytes each
    vst.64.b [va2+0], v2
    vst.32.h [va2+129], v2
    vst.16.w [va2+258], v2
    vst.4.w [va2+387], v2 || vaadd va2, 512
    (vp1) vst.64.b [va2+4], v2
    (vp1) vst.64.h [va2+133], v2
    (vp1) vst.64.w [va2+262], v2
    (vp1) vst.32.b [va2+391], v2 || vaadd va2, 512
    (vp1) vst.32.h [va2+8], v2
    (vp1) vst.32.w [va2+137], v2
    (vp1) vst.16.b [va2+266], v2
    (vp1) vst.16.h [va2+395], v2 || vaadd va2, 512
    (vp1) vst.16.w [va2+12], v2
    (vp1) vst.4.b [va2+141], v2
    (vp1) vst.4.h [va2+270], v2
    (vp1) vst.4.w [va2+399], v2
    halt

.check 0x41000 1024
.check 0x42000 2048

.data 0x40000
    .byte 1, 0, 0, 1, 1, 1, 0, 0, 0, 0, 1, 0, 1, 0, 1, 1
    .byte 0, 1, 1, 0, 0, 0, 0, 1, 1, 1, 1, 1, 0, 1, 0, 0
    .byte 1, 1, 0, 0, 1, 0, 1, 0, 0, 1, 0, 1, 1, 0, 0, 1
    .byte 0, 0, 0, 1, 0, 1, 1, 1, 1, 0, 0, 0, 1, 1, 0, 1
.data 0x40040
    .word 0x13121110, 0x17161514, 0x1b1a1918, 0x1f1e1d1c, 0x23222120, 0x27262524, 0x2b2a2928, 0x2f2e2d2c
    .word 0x33323130, 0x37363534, 0x3b3a3938, 0x3f3e3d3c, 0x43424140, 0x47464544, 0x4b4a4948, 0x4f4e4d4c
    .word 0x53525150, 0x57565554, 0x5b5a5958, 0x5f5e5d5c, 0x63626160, 0x67666564, 0x6b6a6968, 0x6f6e6d6c
    .word 0x73727170, 0x77767574, 0x7b7a7978, 0x7f7e7d7c, 0x83828180, 0x87868584, 0x8b8a8988, 0x8f8e8d8c
    .word 0x93929190, 0x97969594, 0x9b9a9998, 0x9f9e9d9c, 0xa3a2a1a0, 0xa7a6a5a4, 0xabaaa9a8, 0xafaeadac
    .word 0xb3b2b1b0, 0xb7b6b5b4, 0xbbbab9b8, 0xbfbebdbc, 0xc3c2c1c0, 0xc7c6c5c4, 0xcbcac9c8, 0xcfcecdcc
