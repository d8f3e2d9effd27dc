; -----------------------------------------------------------------------------
; trace_kernel_rti.s : a handler's own kernel ahead of its rti
; -----------------------------------------------------------------------------

; The handler of line 3 starts a kernel, waits for it and returns. No atom
; covers the kernel's packets, and the halt that follows gives its positions.
    movi r1, 0x0400 || movi r2, 0x0008
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r6, 40
    csrw STATUS, r3 || vmov.w v1, r3
    movi r41, 0x0100 || movi r40, 0
    movi r7, 0
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    addi r7, r7, 1
    stw r7, [r41+0]
    stw r40, [r41+4]
    halt

.org 0x40c
    start_l kb_add || addi r40, r40, 1
    wait
    rti

.org 0x600
.kernel kb_add
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
.endkernel

.check 0x10100 8

.stim 20 irq 3 1
.stim 21 irq 3 0
