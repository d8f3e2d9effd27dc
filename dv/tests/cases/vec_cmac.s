; Complex multiply-accumulate: chains, 40-bit wrap, vacc.rd rounding, vcmul, vmulq

.equ OUT0 0x1000

    movi r1, OUT0 || movi r9, 300
    csrw VA_ADDR1, r1 || movi r5, 0x4000
    vld.w v1, [va0+0] || movhi r5, 0xc000
    vld.w v2, [va0+64] || movi r6, -32768
    vld.w v3, [va0+128]
    vld.w v4, [va0+192]
    nop
    nop
    nop
    nop

; replace, then back-to-back chains on two accumulators in both slots
    vcmac.zero acc0, v1, v2 || vcmac.zero.conj acc1, v1, v2
    vcmac acc0, v3, v4 || vcmac.sub acc1, v3, v4
    vcmac.conj acc0, v2, v1 || vcmac.conj.sub acc1, v4, v3
    vcmac acc0, v1, r5 || vcmac.zero.sub acc2, v1, r5
    nop
    nop
    nop
    vacc.rd v8, acc0, 0 || vacc.rd v9, acc1, 1
    vacc.rd v10, acc0, 15 || vacc.rd v11, acc2, 31
    vacc.rd v12, acc1, 16 || vacc.rd v13, acc2, 8
    nop
    vst.w [va1]+, v8
    vst.w [va1]+, v9
    vst.w [va1]+, v10
    vst.w [va1]+, v11
    vst.w [va1]+, v12
    vst.w [va1]+, v13

; 300 products near 2^31 push acc3 past the 40-bit range
    vcmac.zero acc3, v3, v3
    loop lp0, r9, wrap_body, wrap_body
    nop
    nop
wrap_body:
    vcmac acc3, v3, v3
    nop
    nop
    nop
    vacc.rd v14, acc3, 0 || vacc.rd v15, acc3, 24
    (vp0) vacc.rd v16, acc3, 31
    nop
    nop
    vst.w [va1]+, v14
    vst.w [va1]+, v15
    vst.w [va1]+, v16

; rounded products
    vcmul v17, v1, v2 || vcmul.conj v18, v1, v2
    vcmul v19, v3, v4 || vcmul v20, v4, r5
    vmulq.h v21, v1, v2 || vmulq.h v22, v3, r6
    vmulq.h v23, v3, v3
    vst.w [va1]+, v17
    vst.w [va1]+, v18
    vst.w [va1]+, v19
    vst.w [va1]+, v20
    vst.w [va1]+, v21
    vst.w [va1]+, v22
    vst.w [va1]+, v23
    halt

.check 0x41000 1088

.data 0x40000
    .half 0x8000, 0x8000, 0x7fff, 0x7fff, 0x8000, 0x7fff, 1, -1
    .half 0x4000, 0xc000, 0, 0, 12345, -23456, 0x8001, 0x8000
    .half 100, -100, -1, -1, 32767, 0, 0, 32767
    .half 0x8000, 0, 0, 0x8000, 300, 400, -500, 600
.data 0x40040
    .half 0x8000, 0x7fff, 0x8000, 0x8000, 0x7fff, 0x7fff, -1, 1
    .half 0x4000, 0x4000, 77, -88, -32768, 32767, 0x7fff, 0x8000
    .half 1, 1, -1, 0, 0x8000, 0x8000, 32767, 32767
    .half 0x8000, 0x8000, 2, 3, -4, 5, 6, -7
.data 0x40080
    .half 0x8000, 0x8000, 0x8000, 0x8000, 0x8000, 0x8000, 0x8000, 0x8000
    .half 0x8000, 0x8000, 0x8000, 0x8000, 0x8000, 0x8000, 0x8000, 0x8000
    .half 0x8000, 0x8001, 0x8000, 0x8001, 0x8000, 0x8001, 0x8000, 0x8001
    .half 0x8001, 0x8000, 0x8001, 0x8000, 0x7fff, 0x8000, 0x8000, 0x7fff
.data 0x400c0
    .half 0x7fff, 0x7fff, 0x8000, 0x7fff, 0x7fff, 0x8000, 0x8000, 0x8000
    .half 1, 2, 3, 4, 5, 6, 7, 8
    .half -9, 10, -11, 12, -13, 14, -15, 16
    .half 0x4000, 0x4000, 0xc000, 0xc000, 0x2000, 0xe000, 0x1000, 0xf000
