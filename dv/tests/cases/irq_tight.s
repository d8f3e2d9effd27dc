; -----------------------------------------------------------------------------
; irq_tight.s : interrupts in tight mode, entry state and priority
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x002c
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r40, 0
    csrw STATUS, r3 || movi r41, 0x0100
    movi r4, 0 || movi r5, 40
    loop lp0, r5, spin, spin_end
    nop
    nop
spin:
    addi r4, r4, 1
    nop
spin_end:
    nop

    csrr r6, IRQ_PENDING
    nop
    stw r4, [r0+0x180]
    stw r6, [r0+0x184]
    stw r40, [r0+0x188]
    halt

; lines 2, 3 and 5: each handler stores CAUSE, EPC and ESTATUS and counts
.org 0x408
    br handler
.org 0x40c
    br handler
.org 0x414
    br handler

handler:
    csrr r10, CAUSE || addi r40, r40, 1
    csrr r11, EPC
    csrr r12, ESTATUS
    stw r10, [r41+0]
    stw r11, [r41+4]
    stw r12, [r41+8]
    addi r41, r41, 12
    rti

.stim 30 irq 3 1
.stim 31 irq 3 0
.stim 60 irq 5 1
.stim 60 irq 2 1
.stim 80 irq 5 0
.stim 80 irq 2 0

.check 0x10100 64
.check 0x10180 16
