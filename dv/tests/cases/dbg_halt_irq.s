; -----------------------------------------------------------------------------
; dbg_halt_irq.s : HALT inside an interrupt window, and RUN with the line pending
; -----------------------------------------------------------------------------

; line 2 rises in 30 and its window opens in 31. The HALT request of 32 turns
; the window into a debug halt with the same boundary, so the core halts in 37
; without the entry. RUN in 50 takes the pending line with its window from 52
; and the handler's first packet in 57.
.stim 30 irq 2 1
.stim 31 irq 2 0
.stim 31 apb 004 0000000a
.stim 40 apbr 070
.stim 42 apbr 014
.stim 44 apbr 008
.stim 50 apb 004 00000009
.stim 60 apbr 070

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

; line 2 records its EPC
.org 0x408
    movi r20, 0x55
    csrr r21, EPC
    nop
    rti

.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
