; Software-pipelined kernel: every packet loads a row, stores the row loaded
; six packets earlier and adds its product into one vcmac chain

    movi r1, 8 || movi r2, 0x1000
    movhi r2, 2 || movi r3, 0x0400
    csrw VA_ADDR2, r2 || movhi r3, 0x7c00
    vmov.w v1, r3 || movi r4, 4
    csrw VA_STEP0, r1 || movi r5, 1
    csrw VA_MODE0, r5

; prologue
    vld.w v8, [va0]+
    vld.w v9, [va0]+
    vld.w v10, [va0]+
    vld.w v11, [va0]+
    vld.w v12, [va0]+ || vcmac.zero acc0, v1, v1
    vld.w v13, [va0]+
    loop lp0, r4, body, body_end
    nop
    nop
body:
    vld.w v8, [va0]+ || vst.w [va2]+, v8 || vcmac acc0, v8, v1
    vld.w v9, [va0]+ || vst.w [va2]+, v9 || vcmac acc0, v9, v1
    vld.w v10, [va0]+ || vst.w [va2]+, v10 || vcmac acc0, v10, v1
    vld.w v11, [va0]+ || vst.w [va2]+, v11 || vcmac acc0, v11, v1
    vld.w v12, [va0]+ || vst.w [va2]+, v12 || vcmac acc0, v12, v1
body_end:
    vld.w v13, [va0]+ || vst.w [va2]+, v13 || vcmac acc0, v13, v1

; epilogue
    vst.w [va2]+, v8 || vcmac acc0, v8, v1
    vst.w [va2]+, v9 || vcmac acc0, v9, v1
    vst.w [va2]+, v10 || vcmac acc0, v10, v1
    vst.w [va2]+, v11 || vcmac acc0, v11, v1
    vst.w [va2]+, v12 || vcmac acc0, v12, v1
    vst.w [va2]+, v13 || vcmac acc0, v13, v1
    nop
    nop
    nop
    vacc.rd v2, acc0, 8 || vacc.rd v3, acc0, 0
    nop
    nop
    nop
    vst.w [va2]+, v2
    vst.w [va2]+, v3
    halt

.check 0x61000 2048

.data 0x40000
    .word 0x00010001, 0x00020003, 0x7fff8000, 0x80007fff, 0x12345678, 0x9abcdef0, 0x0badf00d, 0xdeadbeef
    .word 0x11111111, 0x22222222, 0x33333333, 0x44444444, 0x55555555, 0x66666666, 0x77777777, 0x88888888
    .word 0x99999999, 0xaaaaaaaa, 0xbbbbbbbb, 0xcccccccc, 0xdddddddd, 0xeeeeeeee, 0xffffffff, 0x00000000
    .word 0x01020304, 0x05060708, 0x090a0b0c, 0x0d0e0f10, 0x11121314, 0x15161718, 0x191a1b1c, 0x1d1e1f20
    .word 0x21222324, 0x25262728, 0x292a2b2c, 0x2d2e2f30, 0x31323334, 0x35363738, 0x393a3b3c, 0x3d3e3f40
    .word 0x41424344, 0x45464748, 0x494a4b4c, 0x4d4e4f50, 0x51525354, 0x55565758, 0x595a5b5c, 0x5d5e5f60
    .word 0x61626364, 0x65666768, 0x696a6b6c, 0x6d6e6f70, 0x71727374, 0x75767778, 0x797a7b7c, 0x7d7e7f80
    .word 0x81828384, 0x85868788, 0x898a8b8c, 0x8d8e8f90, 0x91929394, 0x95969798, 0x999a9b9c, 0x9d9e9fa0
    .word 0xa1a2a3a4, 0xa5a6a7a8, 0xa9aaabac, 0xadaeafb0, 0xb1b2b3b4, 0xb5b6b7b8, 0xb9babbbc, 0xbdbebfc0
    .word 0xc1c2c3c4, 0xc5c6c7c8, 0xc9cacbcc, 0xcdcecfd0, 0xd1d2d3d4, 0xd5d6d7d8, 0xd9dadbdc, 0xdddedfe0
