; -----------------------------------------------------------------------------
; couple_trap_kernel_illegal.s : a scalar slot in a kernel packet ends the kernel
; -----------------------------------------------------------------------------

    movi r1, 0x0101 || movi r2, 2
    vmov.w v1, r1
    start_l kb_bad
    addi r3, r2, 1
    addi r4, r2, 2
    addi r5, r2, 3
    addi r6, r2, 4
    addi r7, r2, 5
    addi r8, r2, 6
    addi r9, r2, 7
    addi r10, r2, 8
    addi r11, r2, 9
    wait
    halt

.org 0x700
.kernel kb_bad
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1 || addi r20, r2, 1
    valu.add.w v5, v1, v1
.endkernel
