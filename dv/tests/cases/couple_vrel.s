; -----------------------------------------------------------------------------
; couple_vrel.s : vrel enters loose mode and wait returns to tight mode
; -----------------------------------------------------------------------------

    movi r1, 0x0202 || movi r2, 0x0400
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vrel
    csrr r3, STATUS
    addi r4, r3, 1
    wait
    csrr r5, STATUS
    valu.add.w v2, v1, v1
    nop
    nop
    nop
    vst.w [va0+0], v2
    stw r3, [r0+0x100]
    stw r5, [r0+0x104]
    halt

.check 0x10100 8
.check 0x40400 64
