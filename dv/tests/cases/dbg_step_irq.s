; -----------------------------------------------------------------------------
; dbg_step_irq.s : a step that meets a pending interrupt, then steps in the handler
; -----------------------------------------------------------------------------

; line 3 rises while the core is halted, the first step issues the handler's
; first packet, two more steps stay in the handler, and RUN returns to it
.stim 20 apb 004 0000000a
.stim 30 irq 3 1
.stim 31 irq 3 0
.stim 40 apb 004 0000000c
.stim 58 apbr 014
.stim 60 apbr 070
.stim 62 apb 004 0000000c
.stim 76 apbr 014
.stim 78 apb 004 0000000c
.stim 92 apbr 014
.stim 94 apbr 008
.stim 96 apb 004 00000009

    movi r1, 0x0400 || movi r2, 0x0008
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r41, 0x0100
    csrw STATUS, r3 || movi r7, 0
    movi r9, 20
    loop lp0, r9, body, body_end
    nop
body:
    addi r7, r7, 1
body_end:
    nop
    stw r7, [r41+0]
    stw r20, [r41+4]
    stw r21, [r41+8]
    stw r22, [r41+12]
    halt

; line 3 saves its EPC and CAUSE
.org 0x40c
    movi r20, 0x33
    csrr r21, EPC
    csrr r22, CAUSE
    addi r20, r20, 1
    rti

.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
