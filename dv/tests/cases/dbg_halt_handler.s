; -----------------------------------------------------------------------------
; dbg_halt_handler.s : CTRL.HALT inside an interrupt handler, and RUN returns
; -----------------------------------------------------------------------------

; line 2 rises in 30, the handler runs from 36, and HALT stops it in its loop
.stim 30 irq 2 1
.stim 31 irq 2 0
.stim 44 apb 004 0000000a
.stim 54 apbr 070
.stim 56 apbr 014
.stim 58 apbr 008
.stim 64 apb 004 00000009

    movi r1, 0x0400 || movi r2, 0x0004
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r41, 0x0100
    csrw STATUS, r3 || movi r7, 0
    movi r9, 30
    loop lp0, r9, body, body_end
    nop
body:
    addi r7, r7, 1
body_end:
    nop
    stw r7, [r41+0]
    stw r20, [r41+4]
    stw r21, [r41+8]
    halt

; line 2 counts in a loop of its own
.org 0x408
    movi r20, 0 || movi r22, 12
    csrr r21, EPC
    loop lp1, r22, hbody, hbody_end
    nop
    nop
hbody:
    addi r20, r20, 2
hbody_end:
    nop
    rti

.data 0x10100
.word 0, 0, 0
.check 0x10100 16
