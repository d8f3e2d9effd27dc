; -----------------------------------------------------------------------------
; couple_trap_deadlock_startl.s : start_l held behind a kernel held on an empty pop
; -----------------------------------------------------------------------------

    movi r1, 0x0101 || movi r2, 2
    vmov.w v1, r1
    ibpf kb_pop
    ibpf kb_next
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    start_l kb_pop
    addi r3, r2, 1
    start_l kb_next
    addi r4, r2, 2
    halt

.org 0x500
.kernel kb_pop
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, bcq
.endkernel

.kernel kb_next
    valu.add.w v4, v1, v1
.endkernel
