; -----------------------------------------------------------------------------
; irq_parity_loose.s : a parity trap of a kernel load in the interrupt window
; -----------------------------------------------------------------------------

.apb 0x004 0
.apb 0x024 1

    movi r1, 0x0400 || movi r2, 0x0008
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, trap
    csrw TVEC, r4 || movi r5, 0x1000
    csrw VA_ADDR2, r5 || movi r41, 0x0100
    vmov.w v1, r3 || movi r6, 0x0800
    csrw VA_ADDR0, r6
    csrw STATUS, r3
    nop

; byte column 0 of 0x1000 is written with bad parity
    vst.4.w [va2+0], v1
    ibpf kb_load
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop

; each kernel load of the bad byte is issued 0, 1, 2 and 3 cycles before the rise
    start_l kb_load
    addi r7, r3, 1
    addi r8, r3, 2
    wait
    start_l kb_load
    addi r7, r3, 3
    addi r8, r3, 4
    wait
    start_l kb_load
    addi r7, r3, 5
    addi r8, r3, 6
    wait
    start_l kb_load
    addi r7, r3, 7
    addi r8, r3, 8
    wait
    halt

.org 0x200
.kernel kb_load
    valu.add.w v6, v1, v1
    vld.w v5, [va2+0]
    valu.add.w v7, v1, v1
    nop
.endkernel

; the trap ended the kernel, so the handler returns to the SU
trap:
    csrr r10, CAUSE
    csrr r11, TVAL
    csrr r12, EPC
    csrr r13, STATUS
    stw r10, [r41+0]
    stw r11, [r41+4]
    stw r12, [r41+8]
    stw r13, [r41+12] || addi r41, r41, 16
    rti

.org 0x40c
    csrr r10, CAUSE
    csrr r11, EPC
    csrr r12, ESEQ
    stw r10, [r41+0]
    stw r11, [r41+4]
    stw r12, [r41+8] || addi r41, r41, 16
    rti

.check 0x10100 128

.data 0x41000
    .space 64

; the kernel loads issue in cycles 25, 60, 95 and 130 of the run
.stim 25 irq 3 1
.stim 26 irq 3 0
.stim 61 irq 3 1
.stim 62 irq 3 0
.stim 97 irq 3 1
.stim 98 irq 3 0
.stim 133 irq 3 1
.stim 134 irq 3 0
