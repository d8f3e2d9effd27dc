; -----------------------------------------------------------------------------
; couple_trap_csr_empty.s : a csrr of BCQ_DATA with the queue empty in tight mode
; -----------------------------------------------------------------------------

    movi r1, 0x0123 || movi r2, 2
    csrw BCQ_DATA, r1
    nop
    nop
    nop
    csrr r3, BCQ_DATA
    csrr r4, BCQ_DATA || addi r5, r2, 1
    addi r6, r2, 2
    halt
