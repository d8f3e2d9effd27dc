; -----------------------------------------------------------------------------
; couple_trap_kernel_overwrite.s : ibpf over the running kernel
; -----------------------------------------------------------------------------

    movi r1, 0x0101 || movi r2, 2
    vmov.w v1, r1
    ibpf kb_run
    ibpf kb_far
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    start_l kb_run
    addi r3, r2, 1
    ibpf kb_clash
    addi r4, r2, 2
    wait
    halt

.org 0x600
.kernel kb_run
    valu.add.w v2, v1, v1
    nop
    nop
    nop
    nop
    nop
    valu.add.w v3, v1, v1
.endkernel

.org 0x610
.kernel kb_far
    valu.add.w v4, v1, v1
.endkernel

.org 0x684
.kernel kb_clash
    valu.add.w v5, v1, v1
.endkernel
