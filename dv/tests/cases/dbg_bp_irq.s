; -----------------------------------------------------------------------------
; dbg_bp_irq.s : a breakpoint and an interrupt request in one cycle
; -----------------------------------------------------------------------------

; BP0 on packet 0x00a matches in 13, the cycle of line 2's request, so the
; breakpoint wins and the line stays pending. RUN takes the line first, and the
; entry ends the breakpoint's mask, so BP0 matches again after rti.
.apb 0x040 0x8000000a
.stim 12 irq 2 1
.stim 13 irq 2 0
.stim 22 apbr 070
.stim 24 apbr 014
.stim 26 apb 004 00000009
.stim 50 apbr 070
.stim 52 apbr 014
.stim 54 apb 004 00000009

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
    addi r7, r7, 1
    addi r7, r7, 2
    addi r7, r7, 4
    stw r7, [r41+0]
    stw r20, [r41+4]
    stw r21, [r41+8]
    halt

; line 2 records its EPC
.org 0x408
    movi r20, 0x55
    csrr r21, EPC
    nop
    rti

.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
