; -----------------------------------------------------------------------------
; couple_trap_loose_vector.s : a vector slot from the SU in loose mode
; -----------------------------------------------------------------------------

    movi r1, 0x0101 || movi r2, 2
    vmov.w v1, r1
    vrel
    addi r3, r2, 1
    valu.add.w v2, v1, v1 || addi r4, r2, 2
    addi r5, r2, 3
    halt
