; -----------------------------------------------------------------------------
; couple_trap_full_tight.s : a push to the full queue with no kernel to pop
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 2
    bpush r1
    bpush r2
    bpush r1
    bpush r2
    bpush r1
    bpush r2
    bpush r1
    bpush r2
    bpush r1
    bpush r2
    bpush r1
    bpush r2
    bpush r1
    bpush r2
    bpush r1
    bpush r2
    addi r3, r1, 1
    bpush r3
    addi r4, r1, 2
    halt
