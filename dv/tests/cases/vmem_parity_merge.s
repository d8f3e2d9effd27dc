; A byte taken from the delayed-store buffer is not parity checked, while the
; RAM copy under it carries inverted parity from an injected write

.apb 0x024 0x1

    movi r1, 0x0100 || movi r2, 0x0300
    csrw VA_ADDR0, r1
    csrw VA_ADDR1, r2
    nop
    vld.w v1, [va1+0]
    vld.w v2, [va1+64]
    nop
    nop
    nop
    nop
    nop
    nop

; the first store drains into the RAM with bad parity in column 0
    vst.4.w [va0+0], v1
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop

; the second store stays buffered while loads hold the port
    vst.4.w [va0+0], v2
    vld.w v3, [va1+128]
    vld.w v4, [va1+192]
    vld.4.w v5, [va0+0]
    nop
    nop
    nop
    nop
    nop
    nop
    halt

.check 0x40300 256

.data 0x40300
    .word 0x11111111, 0x11111112, 0x11111113, 0x11111114, 0x11111115, 0x11111116, 0x11111117, 0x11111118
    .word 0x11111119, 0x1111111a, 0x1111111b, 0x1111111c, 0x1111111d, 0x1111111e, 0x1111111f, 0x11111120
    .word 0x22222221, 0x22222222, 0x22222223, 0x22222224, 0x22222225, 0x22222226, 0x22222227, 0x22222228
    .word 0x22222229, 0x2222222a, 0x2222222b, 0x2222222c, 0x2222222d, 0x2222222e, 0x2222222f, 0x22222230
    .word 0x33333331, 0x33333332, 0x33333333, 0x33333334, 0x33333335, 0x33333336, 0x33333337, 0x33333338
    .word 0x33333339, 0x3333333a, 0x3333333b, 0x3333333c, 0x3333333d, 0x3333333e, 0x3333333f, 0x33333340
    .word 0x44444441, 0x44444442, 0x44444443, 0x44444444, 0x44444445, 0x44444446, 0x44444447, 0x44444448
    .word 0x44444449, 0x4444444a, 0x4444444b, 0x4444444c, 0x4444444d, 0x4444444e, 0x4444444f, 0x44444450
