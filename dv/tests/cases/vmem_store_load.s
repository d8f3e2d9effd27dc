; A store followed by loads in each of the next six packets
; Loads one and two packets after the store touch its lines but not its bytes.

    movi r1, 0x1000 || movi r2, 0x2000
    csrw VA_ADDR1, r1 || movi r3, 0x0101
    csrw VA_ADDR2, r2 || movhi r3, 0x0101
    movi r4, 0x3000 || movi r5, 0x7777
    csrw VA_ADDR3, r4 || movhi r5, 0x7777
    vmov.w v1, r3 || vmov.w v2, r5
    vmov.w v8, r0 || vmov.w v9, r0
    vmov.w v10, r0 || vmov.w v11, r0
    vmov.w v12, r0 || vmov.w v13, r0
    vmov.w v14, r0 || vmov.w v15, r0
    vmov.w v16, r0 || vmov.w v17, r0
    vmov.w v18, r0 || vmov.w v19, r0
    movi r6, 0x3100 || movi r7, 0
    csrw VA_ADDR4, r6 || movhi r7, 2
    csrw VA_ADDR5, r7

; aligned line: store bytes 16 to 31
    vst.16.w [va1+16], v1
    vld.16.w v8, [va1+32]
    vld.16.w v9, [va1+0]
    vld.w v10, [va1+0]
    vld.w v11, [va1+16]
    vld.16.w v12, [va1+16]
    vld.4.b v13, [va1+28]

; unaligned: store 64 bytes across two lines
    vst.w [va2+40], v2
    vld.4.w v14, [va2+36]
    vld.16.w v15, [va2+104]
    vld.w v16, [va2+8]
    vld.w v17, [va2+40]
    vld.w v18, [va2+72]
    vld.4.h v19, [va2+103]

; a store and a load of the other half in one packet
    vst.w [va3+3], v1 || vld.w v20, [va5+0]
    vld.w v21, [va5+5] || vst.w [va3+70], v2
    nop
    vld.w v22, [va3+3]
    vld.w v23, [va3+70]
    nop
    vst.w [va4]+, v8
    vst.w [va4]+, v9
    vst.w [va4]+, v10
    vst.w [va4]+, v11
    vst.w [va4]+, v12
    vst.w [va4]+, v13
    vst.w [va4]+, v14
    vst.w [va4]+, v15
    vst.w [va4]+, v16
    vst.w [va4]+, v17
    vst.w [va4]+, v18
    vst.w [va4]+, v19
    vst.w [va4]+, v20
    vst.w [va4]+, v21
    vst.w [va4]+, v22
    vst.w [va4]+, v23
    halt

.check 0x41000 128
.check 0x42000 192
.check 0x43000 1280

.data 0x41000
    .word 0x03020100, 0x07060504, 0x0b0a0908, 0x0f0e0d0c, 0x13121110, 0x17161514, 0x1b1a1918, 0x1f1e1d1c
    .word 0x23222120, 0x27262524, 0x2b2a2928, 0x2f2e2d2c, 0x33323130, 0x37363534, 0x3b3a3938, 0x3f3e3d3c
.data 0x42000
    .word 0x83828180, 0x87868584, 0x8b8a8988, 0x8f8e8d8c, 0x93929190, 0x97969594, 0x9b9a9998, 0x9f9e9d9c
    .word 0xa3a2a1a0, 0xa7a6a5a4, 0xabaaa9a8, 0xafaeadac, 0xb3b2b1b0, 0xb7b6b5b4, 0xbbbab9b8, 0xbfbebdbc
    .word 0xc3c2c1c0, 0xc7c6c5c4, 0xcbcac9c8, 0xcfcecdcc, 0xd3d2d1d0, 0xd7d6d5d4, 0xdbdad9d8, 0xdfdedddc
    .word 0xe3e2e1e0, 0xe7e6e5e4, 0xebeae9e8, 0xefeeedec, 0xf3f2f1f0, 0xf7f6f5f4, 0xfbfaf9f8, 0xfffefdfc
.data 0x60000
    .word 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18
