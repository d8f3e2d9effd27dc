; HALF_CONFLICT: VL0 and VL1 reach one VMEM half, with TRAP_HALT set

    movi r1, 0x100 || movi r2, 0
    movhi r2, 2 || movi r3, 0x200
    csrw VA_ADDR1, r1
    csrw VA_ADDR2, r2
    csrw VA_ADDR3, r3
    vld.w v1, [va0+0] || vld.w v2, [va2+0]
    nop
    nop
    nop
    nop
    nop
    vst.w [va1+0], v1 || vst.w [va2+64], v2
    vst.w [va3+0], v1 || vaadd va1, 64
conflict:
    vst.w [va1+0], v2 || vld.w v3, [va3+0]
    vst.w [va1+64], v1
    halt

.check 0x40000 1024
.check 0x60000 128

.data 0x40000
    .word 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
.data 0x60000
    .word 0x21, 0x22, 0x23, 0x24, 0x25, 0x26, 0x27, 0x28, 0x29, 0x2a, 0x2b, 0x2c, 0x2d, 0x2e, 0x2f, 0x30
