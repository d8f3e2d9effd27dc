; -----------------------------------------------------------------------------
; irq_inflight_ie_set.s : line 0 rising as a csrw sets STATUS.IE again
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 3
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r40, 0
    csrw STATUS, r3 || movi r43, 0x00e0

; trial 0: the set issues in cycle 12 as line 0 rises, and line 1 rises in 19
    csrw IRQ_PENDING, r2 || addi r43, r43, 32
    nop
    nop
    nop
    nop
    csrw STATUS, r3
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
    csrr r5, STATUS
    stw r5, [r43+0]

; trial 1: line 0 rises in 63, a cycle before the set is due, and line 1 in 70
    csrw IRQ_PENDING, r2 || addi r43, r43, 32
    nop
    nop
    nop
    nop
    csrw STATUS, r3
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
    csrr r5, STATUS
    stw r5, [r43+0]

; trial 2: the set issues in cycle 116, line 0 rises in 117 and line 1 in 124
    csrw IRQ_PENDING, r2 || addi r43, r43, 32
    nop
    nop
    nop
    nop
    csrw STATUS, r3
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
    csrr r5, STATUS
    stw r5, [r43+0]

    stw r40, [r0+0x160]
    halt

; line 0 records STATUS, EPC and ESTATUS, clears IE and returns
.org 0x400
    csrr r20, STATUS || addi r40, r40, 1
    csrr r21, EPC || stw r20, [r43+4]
    csrr r22, ESTATUS || stw r21, [r43+8]
    br line0_end || stw r22, [r43+12]

; line 1 records the same
.org 0x404
    csrr r24, STATUS || addi r40, r40, 16
    csrr r25, EPC || stw r24, [r43+16]
    csrr r26, ESTATUS || stw r25, [r43+20]
    br line1_end || stw r26, [r43+24]

line0_end:
    csrw STATUS, r0
    nop
    nop
    nop
    nop
    rti

line1_end:
    rti

.check 0x10100 104

.stim 12 irq 0 1
.stim 13 irq 0 0
.stim 19 irq 1 1
.stim 20 irq 1 0
.stim 63 irq 0 1
.stim 64 irq 0 0
.stim 70 irq 1 1
.stim 71 irq 1 0
.stim 117 irq 0 1
.stim 118 irq 0 0
.stim 124 irq 1 1
.stim 125 irq 1 0
