; -----------------------------------------------------------------------------
; trap_acc_double.s : ACC_DOUBLE decode trap with TRAP_HALT set
; -----------------------------------------------------------------------------

    movi r1, 0x1234 || movi r2, 0x0101
    vmov.w v1, r1 || vmov.w v2, r2
    nop
    nop
    nop
    vcmac.zero acc0, v1, v2 || vcmac.zero acc1, v1, v2
    nop
    nop
    nop
    vcmac acc2, v1, v2 || vcmac.sub acc2, v2, v1
    addi r3, r1, 1
    halt
