; -----------------------------------------------------------------------------
; trap_bcq_empty.s : BCQ_EMPTY decode trap of a .vq form in tight mode
; -----------------------------------------------------------------------------

    movi r1, 0x1234 || movi r2, 0x0101
    vmov.w v1, r1 || vmov.w v2, r2
    nop
    nop
    nop
    valu.add.w v3, v1, v2
    valu.add.w v4, v1, bcq || addi r3, r1, 1
    addi r4, r1, 2
    halt
