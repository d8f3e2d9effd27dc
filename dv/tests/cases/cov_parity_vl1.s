; A parity trap taken by the load of the VL1 slot, from a byte of half 1
; stored with bad parity, while the VL0 load of the packet reads good bytes

.apb 0x024 1

    movi r1, 0x1000 || movi r2, 0x2000
    movhi r1, 2 || movi r3, 0x5a5a
    csrw VA_ADDR2, r1 || movhi r3, 0x1234
    csrw VA_ADDR3, r2
    vmov.w v1, r3
    nop
    nop
    nop

; byte column 0 of 0x21000 is written with bad parity
    vst.4.w [va2+0], v1
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop

    vld.w v6, [va3+0] || vld.w v5, [va2+0]
    nop
    nop
    nop
    nop
    nop
    nop
    halt

.check 0x42000 64

.data 0x42000
    .word 0x01020304, 0x05060708, 0x090a0b0c, 0x0d0e0f10, 0x11121314, 0x15161718, 0x191a1b1c, 0x1d1e1f20
    .word 0x21222324, 0x25262728, 0x292a2b2c, 0x2d2e2f30, 0x31323334, 0x35363738, 0x393a3b3c, 0x3d3e3f40
.data 0x61000
    .word 0x41424344, 0x45464748, 0x494a4b4c, 0x4d4e4f50, 0x51525354, 0x55565758, 0x595a5b5c, 0x5d5e5f60
    .word 0x61626364, 0x65666768, 0x696a6b6c, 0x6d6e6f70, 0x71727374, 0x75767778, 0x797a7b7c, 0x7d7e7f80
