; -----------------------------------------------------------------------------
; couple_trap_loose_bpop.s : an SU bpop in loose mode takes the sequencer's queue
; -----------------------------------------------------------------------------

    movi r1, 0x0040 || movi r2, 2
    bpush r1
    vrel
    addi r3, r2, 1
    nop
    nop
    bpop va1 || addi r4, r2, 2
    addi r5, r2, 3
    halt
