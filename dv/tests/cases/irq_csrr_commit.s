; -----------------------------------------------------------------------------
; irq_csrr_commit.s : csrr of TIU registers in the commit cycle of a csrw to them
; -----------------------------------------------------------------------------

    movi r1, 0x3
    movi r2, 0x5
    movi r3, 0x1
    movi r4, 0x0
    movhi r4, 0x6000
    movi r5, 0x1234
    movi r6, 0x5678

; IRQ_ENABLE, and IRQ_SET, which reads 0
    csrw 0x201, r1
    nop
    nop
    nop
    csrr r10, 0x201
    csrw 0x202, r2
    nop
    nop
    nop
    csrr r11, 0x202
    csrr r12, 0x200

; W1C of one pending bit, and IRQ_OUT_EN
    csrw 0x200, r3
    nop
    nop
    nop
    csrr r13, 0x200
    csrw 0x204, r4
    nop
    nop
    nop
    csrr r14, 0x204

; Time and descriptor of an idle trigger entry
    csrw 0x210, r5
    nop
    nop
    nop
    csrr r15, 0x210
    csrw 0x212, r6
    nop
    nop
    nop
    csrr r16, 0x212
    nop
    stw r10, [r0+0x100]
    stw r11, [r0+0x104]
    stw r12, [r0+0x108]
    stw r13, [r0+0x10c]
    stw r14, [r0+0x110]
    stw r15, [r0+0x114]
    stw r16, [r0+0x118]
    halt

.check 0x10100 0x20
