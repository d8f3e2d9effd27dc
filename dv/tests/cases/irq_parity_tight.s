; -----------------------------------------------------------------------------
; irq_parity_tight.s : a parity trap of an SU load in the interrupt window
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
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop

; each load of the bad byte is issued 0, 1, 2 and 3 cycles before the rise
    vld.w v5, [va2+0]
    addi r7, r3, 1
    addi r8, r3, 2
    nop
    nop
    nop
    nop
    nop
    vld.w v5, [va2+0]
    addi r7, r3, 3
    addi r8, r3, 4
    nop
    nop
    nop
    nop
    nop
    vld.w v5, [va2+0]
    addi r7, r3, 5
    addi r8, r3, 6
    nop
    nop
    nop
    nop
    nop
    vld.w v5, [va2+0]
    addi r7, r3, 7
    addi r8, r3, 8
    nop
    nop
    nop
    nop
    nop
    halt

; the trap handler skips the faulting packet
trap:
    csrr r10, CAUSE
    csrr r11, TVAL
    csrr r12, EPC
    stw r10, [r41+0]
    stw r11, [r41+4] || addi r12, r12, 1
    stw r12, [r41+8] || addi r41, r41, 16
    csrw EPC, r12
    nop
    nop
    nop
    rti

; line 3 follows once the trap handler returns
.org 0x40c
    csrr r10, CAUSE
    csrr r11, EPC
    stw r10, [r41+0]
    stw r11, [r41+4] || addi r41, r41, 16
    rti

.check 0x10100 128

.data 0x41000
    .space 64


; the loads issue in cycles 23, 61, 99 and 137 of the run
.stim 23 irq 3 1
.stim 24 irq 3 0
.stim 62 irq 3 1
.stim 63 irq 3 0
.stim 101 irq 3 1
.stim 102 irq 3 0
.stim 140 irq 3 1
.stim 141 irq 3 0

