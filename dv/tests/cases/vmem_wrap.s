; Unaligned vector accesses that wrap past the end of each VMEM half

    movi r1, 1 || movi r2, 0xffc0
    movhi r2, 1 || movi r3, 0xffc0
    movhi r3, 3 || movi r4, 0x1000
    movi r5, 0x1000 || movi r6, 64
    movhi r5, 2
    csrw VA_ADDR0, r2
    csrw VA_ADDR3, r3
    csrw VA_MODE0, r1
    csrw VA_STEP0, r1
    csrw VA_MODE3, r1
    csrw VA_STEP3, r1
    csrw VA_ADDR1, r4
    csrw VA_ADDR2, r5
    loop lp0, r6, body, body_end
    nop
    nop
body:
    vld.w v1, [va0]+ || vld.w v2, [va3]+
    nop
    nop
    nop
    nop
    nop
body_end:
    vst.w [va1]+, v1 || vst.w [va2]+, v2

; stores across the end of a half, read back three packets later
    movi r7, 0xffe0 || movi r8, 0xfffe
    movhi r7, 1 || movhi r8, 3
    csrw VA_ADDR4, r7 || movi r9, 0x5a5a
    csrw VA_ADDR5, r8 || movhi r9, 0x3c3c
    vmov.w v3, r9 || vmov.w v5, r0
    nop
    nop
    nop
    vst.w [va4+0], v3 || vst.4.w [va5+0], v3
    nop
    nop
    vld.w v4, [va4+16] || vld.16.h v5, [va5+1]
    vst.w [va4+40], v1 || vst.w [va5+3], v2
    nop
    nop
    nop
    nop
    nop
    vst.w [va1]+, v4 || vst.w [va2]+, v5
    halt

.check 0x40000 128
.check 0x41000 4224
.check 0x5ff80 128
.check 0x60000 128
.check 0x61000 4224
.check 0x7ff80 128

.data 0x5ffc0
    .word 0xc3c2c1c0, 0xc7c6c5c4, 0xcbcac9c8, 0xcfcecdcc, 0xd3d2d1d0, 0xd7d6d5d4, 0xdbdad9d8, 0xdfdedddc
    .word 0xe3e2e1e0, 0xe7e6e5e4, 0xebeae9e8, 0xefeeedec, 0xf3f2f1f0, 0xf7f6f5f4, 0xfbfaf9f8, 0xfffefdfc
.data 0x40000
    .word 0x03020100, 0x07060504, 0x0b0a0908, 0x0f0e0d0c, 0x13121110, 0x17161514, 0x1b1a1918, 0x1f1e1d1c
    .word 0x23222120, 0x27262524, 0x2b2a2928, 0x2f2e2d2c, 0x33323130, 0x37363534, 0x3b3a3938, 0x3f3e3d3c
.data 0x7ffc0
    .word 0x43424140, 0x47464544, 0x4b4a4948, 0x4f4e4d4c, 0x53525150, 0x57565554, 0x5b5a5958, 0x5f5e5d5c
    .word 0x63626160, 0x67666564, 0x6b6a6968, 0x6f6e6d6c, 0x73727170, 0x77767574, 0x7b7a7978, 0x7f7e7d7c
.data 0x60000
    .word 0x93929190, 0x97969594, 0x9b9a9998, 0x9f9e9d9c, 0xa3a2a1a0, 0xa7a6a5a4, 0xabaaa9a8, 0xafaeadac
    .word 0xb3b2b1b0, 0xb7b6b5b4, 0xbbbab9b8, 0xbfbebdbc, 0xc3c2c1c0, 0xc7c6c5c4, 0xcbcac9c8, 0xcfcecdcc
