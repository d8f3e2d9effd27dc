; -----------------------------------------------------------------------------
; irq_inflight_restore.s : line 0 rising just after a handler clears IE
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 3
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r30, 0
    csrw STATUS, r3 || movi r32, 0
    movi r41, 0x00f0
    movi r4, 0 || movi r5, 120
    loop lp0, r5, spin, spin
    nop
    nop
spin:
    addi r4, r4, 1

    csrr r6, STATUS
    nop
    stw r4, [r0+0x140]
    stw r6, [r0+0x144]
    stw r30, [r0+0x148]
    stw r32, [r0+0x14c]
    halt

; line 0 records STATUS and returns
.org 0x400
    csrr r20, STATUS || addi r30, r30, 1
    stw r20, [r41+12]
    rti
.org 0x404
    br line1

; line 1 saves its state and sets IE. It clears IE in cycle 48 of its first
; entry and 128 of its second, and restores EPC, ESTATUS and ESEQ in the next
; three packets.
line1:
    csrr r10, EPC || addi r32, r32, 1
    addi r41, r41, 16
    csrr r11, ESTATUS
    csrr r12, ESEQ
    csrw STATUS, r3 || stw r10, [r41+0]
    stw r11, [r41+4]
    stw r12, [r41+8]
    nop
    nop
    csrw STATUS, r0
    csrw EPC, r10
    csrw ESTATUS, r11
    csrw ESEQ, r12
    nop
    nop
    nop
    rti

.check 0x10100 80

; line 0 rises one cycle after the first clear and two after the second
.stim 30 irq 1 1
.stim 31 irq 1 0
.stim 49 irq 0 1
.stim 50 irq 0 0
.stim 110 irq 1 1
.stim 111 irq 1 0
.stim 130 irq 0 1
.stim 131 irq 0 0
