; -----------------------------------------------------------------------------
; couple_trap_kernel_ctl.s : a predicated bpop in a kernel packet is illegal
; -----------------------------------------------------------------------------

    movi r1, 0x0101 || movi r2, 2
    vmov.w v1, r1 || bpush r1
    start_l kb_pred
    addi r3, r2, 1
    addi r4, r2, 2
    addi r5, r2, 3
    addi r6, r2, 4
    wait
    halt

.org 0x100
.kernel kb_pred
    valu.add.w v2, v1, v1
    (p1) bpop va2
    valu.add.w v3, v1, v1
.endkernel
