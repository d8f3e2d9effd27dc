; -----------------------------------------------------------------------------
; irq_rti_ie_set.s : a handler returns with STATUS.IE still set
; -----------------------------------------------------------------------------
; expect error: rti issued with STATUS.IE set

    movi r1, 0x0400 || movi r2, 0x0040
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, 0x0100
    csrw STATUS, r3 || movi r5, 0
    movi r6, 30
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    addi r5, r5, 1
    stw r5, [r4+0]
    halt

; line 6 enables nesting and returns without clearing IE
.org 0x418
    csrw STATUS, r3
    nop
    nop
    nop
    nop
    rti

.stim 20 irq 6 1
.stim 21 irq 6 0

.check 0x10100 8
