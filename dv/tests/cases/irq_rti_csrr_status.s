; -----------------------------------------------------------------------------
; irq_rti_csrr_status.s : STATUS read in the target packet of rti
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

; trial 0: line 0 is taken at the csrr, and its handler returns at once
    csrr r5, STATUS
    csrr r6, STATUS
    stw r5, [r41+0]
    stw r6, [r41+4]
    nop
    nop
    nop
    nop
    nop
    nop

; trial 1: line 1 is taken at the csrr, and its handler clears ESTATUS.IE
    csrr r7, STATUS
    csrr r8, STATUS
    stw r7, [r41+8]
    stw r8, [r41+12]
    csrr r9, IRQ_PENDING
    stw r9, [r41+16]
    stw r40, [r41+20]
    halt

.org 0x400
    rti
.org 0x404
    br line1

line1:
    csrr r20, EPC || addi r40, r40, 16
    csrr r21, ESTATUS || stw r20, [r41+24]
    csrw ESTATUS, r0 || stw r21, [r41+28]
    nop
    nop
    nop
    rti

.check 0x10100 32

.stim 10 irq 0 1
.stim 11 irq 0 0
.stim 28 irq 1 1
.stim 29 irq 1 0
