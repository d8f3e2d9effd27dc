; -----------------------------------------------------------------------------
; couple_trap_full_suspended.s : a full push in a handler with a suspended kernel
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0001
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || vmov.w v1, r3
    csrw STATUS, r3
    start_l kb_long
    wait
    halt

.org 0x100
.kernel kb_long
    loop lp0, 20, body, body_end
body:
    valu.add.w v2, v1, v1
    nop
    nop
body_end:
    valu.add.w v3, v1, v1
.endkernel

; the suspended kernel cannot pop, so the seventeenth push traps
.org 0x400
    br handler

handler:
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r3
    bpush r1
    rti

.stim 25 irq 0 1
.stim 26 irq 0 0
