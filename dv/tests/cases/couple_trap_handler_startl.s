; -----------------------------------------------------------------------------
; couple_trap_handler_startl.s : start_l in a handler with a suspended kernel
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0001
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2
    csrw STATUS, r3 || vmov.w v1, r3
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

.kernel kb_other
    valu.add.w v4, v1, v1
.endkernel

.org 0x400
    addi r4, r3, 1
    start_l kb_other
    rti

.stim 25 irq 0 1
.stim 26 irq 0 0
