; -----------------------------------------------------------------------------
; couple_trap_bpop_empty.s : bpop of an empty queue in tight mode
; -----------------------------------------------------------------------------

    movi r1, 0x0040 || movi r2, 3
    bpush r1
    addi r3, r2, 1
    nop
    nop
    nop
    bpop va0
    addi r4, r2, 2
    bpop va1 || addi r5, r2, 3
    addi r6, r2, 4
    halt
