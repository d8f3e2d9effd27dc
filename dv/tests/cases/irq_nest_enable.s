; -----------------------------------------------------------------------------
; irq_nest_enable.s : a lower line preempts a nesting handler unless disabled
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 0x0022
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r45, 0
    csrw STATUS, r3 || movi r41, 0x0100
    movi r46, 0x0002 || movi r4, 0
    movi r5, 150
    loop lp0, r5, spin, spin
    nop
    nop
spin:
    addi r4, r4, 1

    csrr r6, STATUS
    csrr r7, IRQ_ENABLE
    stw r4, [r0+0x180]
    stw r6, [r0+0x184]
    stw r7, [r0+0x188]
    stw r41, [r0+0x18c]
    halt

.org 0x404
    br line1
.org 0x414
    br line5

; line 1 nests with IE set. On its second entry it first clears the enable of
; line 5, and sets it again after its own clear of IE.
line1:
    csrr r10, EPC || movi r50, 0x11
    csrr r11, ESTATUS || stw r50, [r41+0] || addi r41, r41, 4
    csrr r12, ESEQ || cmpi.ne p1, r45, 0
    (p1) csrw IRQ_ENABLE, r46
    nop
    nop
    nop
    nop
    csrw STATUS, r3 || addi r45, r45, 1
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
    nop
    nop
    csrw STATUS, r0
    (p1) csrw IRQ_ENABLE, r2
    csrw EPC, r10
    csrw ESTATUS, r11
    csrw ESEQ, r12 || movi r50, 0x1f
    stw r50, [r41+0] || addi r41, r41, 4
    nop
    nop
    rti

line5:
    csrr r20, EPC || movi r51, 0x55
    csrr r21, ESTATUS || stw r51, [r41+0] || addi r41, r41, 4
    stw r20, [r41+0] || addi r41, r41, 4
    stw r21, [r41+0] || addi r41, r41, 4
    rti

.check 0x10100 64
.check 0x10180 16

.stim 20 irq 1 1
.stim 21 irq 1 0
.stim 40 irq 5 1
.stim 41 irq 5 0
.stim 100 irq 1 1
.stim 101 irq 1 0
.stim 120 irq 5 1
.stim 121 irq 5 0
