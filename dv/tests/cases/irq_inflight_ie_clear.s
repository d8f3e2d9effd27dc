; -----------------------------------------------------------------------------
; irq_inflight_ie_clear.s : line 0 rising around a csrw that clears STATUS.IE
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 1
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r40, 0
    movi r43, 0x00f0

; trial 0: the clear issues in cycle 16 as line 0 rises
    csrw IRQ_PENDING, r2 || addi r43, r43, 16
    nop
    nop
    nop
    csrw STATUS, r3
    nop
    nop
    nop
    nop
    csrw STATUS, r0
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
    csrr r6, IRQ_PENDING
    stw r5, [r43+0]
    stw r6, [r43+4]

; trial 1: the clear issues in cycle 41 and line 0 rises in 42
    csrw IRQ_PENDING, r2 || addi r43, r43, 16
    nop
    nop
    nop
    csrw STATUS, r3
    nop
    nop
    nop
    nop
    csrw STATUS, r0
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
    csrr r6, IRQ_PENDING
    stw r5, [r43+0]
    stw r6, [r43+4]

; trial 2: the clear issues in cycle 66 and line 0 rises in 68
    csrw IRQ_PENDING, r2 || addi r43, r43, 16
    nop
    nop
    nop
    csrw STATUS, r3
    nop
    nop
    nop
    nop
    csrw STATUS, r0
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
    csrr r6, IRQ_PENDING
    stw r5, [r43+0]
    stw r6, [r43+4]

; trial 3: line 0 rises in 90, a cycle before the clear is due
    csrw IRQ_PENDING, r2 || addi r43, r43, 16
    nop
    nop
    nop
    csrw STATUS, r3
    nop
    nop
    nop
    nop
    csrw STATUS, r0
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
    csrr r6, IRQ_PENDING
    stw r5, [r43+0]
    stw r6, [r43+4]

; trial 4: line 0 rises in 129, two cycles before the clear is due
    csrw IRQ_PENDING, r2 || addi r43, r43, 16
    nop
    nop
    nop
    csrw STATUS, r3
    nop
    nop
    nop
    nop
    csrw STATUS, r0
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
    csrr r6, IRQ_PENDING
    stw r5, [r43+0]
    stw r6, [r43+4]

    stw r40, [r0+0x150]
    halt

; line 0 records STATUS and ESTATUS, clears IE and returns
.org 0x400
    csrr r20, STATUS || addi r40, r40, 1
    csrr r21, ESTATUS
    csrw STATUS, r0 || stw r20, [r43+8]
    stw r21, [r43+12]
    nop
    nop
    nop
    rti

.check 0x10100 96

.stim 16 irq 0 1
.stim 17 irq 0 0
.stim 42 irq 0 1
.stim 43 irq 0 0
.stim 68 irq 0 1
.stim 69 irq 0 0
.stim 90 irq 0 1
.stim 91 irq 0 0
.stim 129 irq 0 1
.stim 130 irq 0 0
