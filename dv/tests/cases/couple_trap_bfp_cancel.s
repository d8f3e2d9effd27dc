; -----------------------------------------------------------------------------
; couple_trap_bfp_cancel.s : cancelled SC0, SC1 and BEXP writes, read by a handler
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, handler || movi r2, 0x0102
    csrw TVEC, r1 || movi r3, 2
    movi r4, 3 || movi r5, 0x77
    nop
    nop
    nop

; the three packets after the fault are cancelled, so their writes never land
    ldw r6, [r2+0]
    csrw SC0, r3
    csrw BEXP, r5
    vbfp.red1
    halt

handler:
    csrr r11, SC1
    csrr r12, BEXP
    csrr r10, SC0
    nop
    stw r10, [r0+0x100]
    stw r11, [r0+0x104]
    stw r12, [r0+0x108]
    halt

.check 0x10100 16
