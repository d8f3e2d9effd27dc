; Scalar forms of vcmul in both V slots

    movi r1, 0x1234 || movi r2, 0x0203
    movhi r1, 0x0567 || movi r3, 0x7f01
    movhi r2, 0x7ff0 || movi r4, 0x1000
    vmov.w v1, r1 || csrw VA_ADDR0, r4
    vmov.w v2, r3
    nop
    nop
    nop
    vcmul v4, v1, r2 || vcmul v5, v2, r1
    nop
    nop
    nop
    vst.w [va0+0], v4
    vst.w [va0+64], v5
    halt

.check 0x41000 128
