; Vector loads and stores at every offset 0 to 63 of a line

    movi r1, 1 || movi r2, 0x1000
    csrw VA_MODE0, r1 || movi r3, 65
    csrw VA_STEP0, r1 || movi r4, 0x2000
    csrw VA_ADDR1, r2 || movhi r4, 2
    csrw VA_ADDR2, r4 || movi r5, 64
    csrw VA_MODE2, r1
    csrw VA_STEP2, r3
    loop lp0, r5, body, body_end
    nop
    nop
body:
    vld.w v1, [va0]+
    nop
    nop
    nop
    nop
    nop
body_end:
    vst.w [va1]+, v1 || vst.w [va2]+, v1
    halt

.check 0x41000 4096
.check 0x62000 4160

.data 0x40000
    .word 0x03020100, 0x07060504, 0x0b0a0908, 0x0f0e0d0c, 0x13121110, 0x17161514, 0x1b1a1918, 0x1f1e1d1c
    .word 0x23222120, 0x27262524, 0x2b2a2928, 0x2f2e2d2c, 0x33323130, 0x37363534, 0x3b3a3938, 0x3f3e3d3c
    .word 0x83828180, 0x87868584, 0x8b8a8988, 0x8f8e8d8c, 0x93929190, 0x97969594, 0x9b9a9998, 0x9f9e9d9c
    .word 0xa3a2a1a0, 0xa7a6a5a4, 0xabaaa9a8, 0xafaeadac, 0xb3b2b1b0, 0xb7b6b5b4, 0xbbbab9b8, 0xbfbebdbc
