; -----------------------------------------------------------------------------
; irq_inflight_ivec.s : line 2 rising as a csrw moves IVEC
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 4
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r7, 0x0500
    csrw STATUS, r3 || movi r43, 0x00f0

; trial 0: the move issues in cycle 13 as line 2 rises
    csrw IRQ_PENDING, r2 || addi r43, r43, 16
    csrw IVEC, r1
    nop
    nop
    nop
    nop
    csrw IVEC, r7
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    csrr r5, IVEC
    stw r5, [r43+0]

; trial 1: line 2 rises in 40, a cycle before the move is due
    csrw IRQ_PENDING, r2 || addi r43, r43, 16
    csrw IVEC, r1
    nop
    nop
    nop
    nop
    csrw IVEC, r7
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    csrr r5, IVEC
    stw r5, [r43+0]

; trial 2: the move issues in cycle 69 and line 2 rises in 70
    csrw IRQ_PENDING, r2 || addi r43, r43, 16
    csrw IVEC, r1
    nop
    nop
    nop
    nop
    csrw IVEC, r7
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    csrr r5, IVEC
    stw r5, [r43+0]

    halt

; line 2 at either IVEC records its vector and EPC
.org 0x408
    csrr r20, EPC || movi r21, 0x0400
    stw r21, [r43+4]
    stw r20, [r43+8]
    rti

.org 0x508
    csrr r20, EPC || movi r21, 0x0500
    stw r21, [r43+4]
    stw r20, [r43+8]
    rti

.check 0x10100 48

.stim 13 irq 2 1
.stim 14 irq 2 0
.stim 40 irq 2 1
.stim 41 irq 2 0
.stim 70 irq 2 1
.stim 71 irq 2 0
