; -----------------------------------------------------------------------------
; couple_trap_full_armed_tight.s : an armed trigger does not hold a full push in
; tight mode
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 2
    trig.arm q0, 500, kb_none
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
    bpush r1
    addi r4, r1, 2
    halt

.org 0x100
.kernel kb_none
    nop
.endkernel
