; -----------------------------------------------------------------------------
; dma_core_parity_trap.s : injected VMEM parity against the core's trap
; -----------------------------------------------------------------------------

.apb 0x004 0
.apb 0x024 0x8
.stim 122 apb 024 0

    movi r1, handler || movi r60, 0
    csrw TVEC, r1 || movi r2, 0x100
    csrw VA_ADDR0, r2 || movi r3, 0x400
    csrw VA_ADDR2, r3 || movi r4, 0x100
    movhi r4, 2 || movi r5, 0x200
    movi r6, 0x200
    movhi r6, 2
    csrw VA_ADDR1, r4
    csrw VA_ADDR3, r5
    csrw VA_ADDR4, r6
    vld.w v1, [va2+0]
    nop
    nop
    nop
    nop
    nop
    nop

; column 3 of both lines drains with bad parity
    vst.w [va0+0], v1
    vst.w [va1+0], v1
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop

; each load of a bad byte traps, VL0 ahead of VL1
    vld.w v2, [va0+0]
    vld.w v3, [va1+0]
    vld.w v4, [va0+0] || vld.w v5, [va1+0]
    vld.4.w v6, [va0+4]
    vld.4.w v7, [va0+1]
    nop
    nop
    nop
    nop
    nop
    nop

; a store held in the buffer behind loads is merged without a check
    vst.w [va3+0], v1
    vld.w v8, [va3+64]
    vld.w v9, [va3+128]
    vld.w v10, [va3+0]
    vld.w v11, [va3+192]
    nop
    nop
    nop
    nop
    nop
    nop

; the injection is cleared by a mid-run APB write while a store waits in
; the buffer, so the store drains with good parity
    vst.w [va4+0], v1
    vld.w v12, [va4+64]
    vld.w v13, [va4+128]
    vld.w v14, [va4+192]
    vld.w v15, [va4+256]
    vld.w v16, [va4+320]
    vld.w v17, [va4+384]
    nop
    nop
    nop
    nop
    nop
    nop
    vld.w v18, [va4+0]
    nop
    nop
    nop
    nop
    nop
    nop
    stw r60, [r5+0x100]
    halt

handler:
    csrr r51, EPC || addi r60, r60, 1
    csrr r52, TVAL
    nop
    addi r51, r51, 1
    csrw EPC, r51
    nop
    nop
    nop
    rti

.data 0x40400
    .word 0x03020100, 0x07060504, 0x0b0a0908, 0x0f0e0d0c, 0x13121110, 0x17161514
    .word 0x1b1a1918, 0x1f1e1d1c, 0x23222120, 0x27262524, 0x2b2a2928, 0x2f2e2d2c
    .word 0x33323130, 0x37363534, 0x3b3a3938, 0x3f3e3d3c
.data 0x40240
    .space 384
.data 0x60240
    .space 384
.check 0x10300 8
.check 0x40400 64
