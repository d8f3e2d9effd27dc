; -----------------------------------------------------------------------------
; dbg_wp_irq.s : a watchpoint request inside an interrupt window
; -----------------------------------------------------------------------------

; The watched load issues in 13 and line 2 rises in 14, so the interrupt window
; is 15 to 17 and the watchpoint request of 16 turns it into a debug halt with
; its boundary, and o_halted rises in 21. RUN then takes the pending line.
.apb 0x050 0x100
.apb 0x054 0x103
.apb 0x058 0x1
.stim 14 irq 2 1
.stim 15 irq 2 0
.stim 24 apbr 070
.stim 26 apbr 014
.stim 28 apb 004 00000009

    movi r1, 0x0400 || movi r2, 0x0004
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r41, 0x0100
    csrw STATUS, r3 || movi r7, 0
    nop
    nop
    nop
    nop
    nop
    nop
    ldw r5, [r41+0]
    addi r7, r7, 1
    addi r7, r7, 2
    addi r7, r7, 4
    addi r7, r7, 8
    stw r7, [r41+4]
    stw r20, [r41+8]
    stw r21, [r41+12]
    halt

; line 2 records its EPC
.org 0x408
    movi r20, 0x55
    csrr r21, EPC
    nop
    rti

.data 0x10100
.word 0x12345678, 0, 0, 0
.check 0x10100 16
