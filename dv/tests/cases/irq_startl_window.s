; -----------------------------------------------------------------------------
; irq_startl_window.s : a line rising from 3 cycles before to 3 after start_l
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0080
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r40, 0
    csrw STATUS, r3 || movi r5, 0x0800
    vmov.w v1, r3 || vmov.w v2, r0
    csrw VA_ADDR0, r5 || movi r41, 0x0100

; warm-up run makes the kernel resident
    start_l kb_acc
    wait

; trial n starts its kernel in the cycle listed beside the stimulus
    start_l kb_acc
    addi r4, r40, 0
    wait
    start_l kb_acc
    addi r4, r40, 0
    wait
    start_l kb_acc
    addi r4, r40, 0
    wait
    start_l kb_acc
    addi r4, r40, 0
    wait
    start_l kb_acc
    addi r4, r40, 0
    wait
    start_l kb_acc
    addi r4, r40, 0
    wait
    start_l kb_acc
    addi r4, r40, 0
    wait
    vst.w [va0+0], v2
    stw r40, [r0+0x140]
    halt

.org 0x100
.kernel kb_acc
    valu.add.w v2, v2, v1
    nop
    nop
    nop
    valu.add.w v2, v2, v1
.endkernel

; line 7 records ESEQ and EPC
.org 0x41c
    csrr r10, ESEQ || addi r40, r40, 1
    csrr r11, EPC
    stw r10, [r41+0]
    stw r11, [r41+4] || addi r41, r41, 8
    rti

.check 0x10100 72
.check 0x40800 64

; start_l issues in cycles 28, 52, 77, 102, 126, 151 and 176 of the run
.stim 25 irq 7 1
.stim 26 irq 7 0
.stim 50 irq 7 1
.stim 51 irq 7 0
.stim 76 irq 7 1
.stim 77 irq 7 0
.stim 102 irq 7 1
.stim 103 irq 7 0
.stim 127 irq 7 1
.stim 128 irq 7 0
.stim 153 irq 7 1
.stim 154 irq 7 0
.stim 179 irq 7 1
.stim 180 irq 7 0
