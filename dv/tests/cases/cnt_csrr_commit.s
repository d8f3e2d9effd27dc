; -----------------------------------------------------------------------------
; cnt_csrr_commit.s : csrr of CNT_CTRL in the commit cycle of a csrw to it
; -----------------------------------------------------------------------------

    movi r1, 0
    movi r2, 3

; RUN cleared, read in the commit cycle and the cycle after
    csrw 0x300, r1
    nop
    nop
    nop
    csrr r10, 0x300
    csrr r11, 0x300

; RUN and CLEAR together, where CLEAR reads 0
    csrw 0x300, r2
    nop
    nop
    nop
    csrr r12, 0x300

; A counter read in the commit cycle of a CLEAR still holds its count, which
; is cleared from the next cycle
    csrw 0x300, r2
    nop
    nop
    nop
    csrr r13, 0x304
    csrr r14, 0x304
    nop
    stw r10, [r0+0x100]
    stw r11, [r0+0x104]
    stw r12, [r0+0x108]
    stw r13, [r0+0x10c]
    stw r14, [r0+0x110]
    halt

.check 0x10100 0x20
