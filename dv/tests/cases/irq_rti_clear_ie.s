; -----------------------------------------------------------------------------
; irq_rti_clear_ie.s : rti returns to a csrw that clears IE, line 1 pending
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 3
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r40, 0
    csrw STATUS, r3 || movi r41, 0x0100
    nop
    nop
    nop
    nop

; line 0 is taken at the clear, and line 1 rises in its handler
    csrw STATUS, r0
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    csrr r5, STATUS
    csrr r6, IRQ_PENDING
    stw r5, [r41+0]
    stw r6, [r41+4]

; line 1 is taken only here
    csrw STATUS, r3
    nop
    nop
    nop
    nop
    nop
    stw r40, [r41+24]
    halt

.org 0x400
    br line0
.org 0x404
    br line1

line0:
    csrr r20, EPC || addi r40, r40, 1
    stw r20, [r41+8]
    rti

line1:
    csrr r21, EPC || addi r40, r40, 16
    csrr r22, ESTATUS || stw r21, [r41+12]
    csrr r23, STATUS || stw r22, [r41+16]
    stw r23, [r41+20]
    rti

.check 0x10100 32

.stim 10 irq 0 1
.stim 11 irq 0 0
.stim 20 irq 1 1
.stim 21 irq 1 0
