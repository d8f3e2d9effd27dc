; -----------------------------------------------------------------------------
; couple_trap_full_loose.s : a full push in loose mode with the sequencer idle
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 2
    vrel
    csrw BCQ_DATA, r1
    bpush r2
    bpush r1
    bpush r2
    bpush r1
    bpush r2
    bpush r1
    bpush r2
    csrw BCQ_DATA, r1
    bpush r2
    bpush r1
    bpush r2
    bpush r1
    bpush r2
    bpush r1
    bpush r2
    bpush r1
    addi r4, r1, 2
    halt
