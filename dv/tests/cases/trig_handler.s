; -----------------------------------------------------------------------------
; trig_handler.s : a trigger due while a handler runs is late
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0020
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || vmov.w v1, r3
    csrw STATUS, r3 || movi r20, 0
    ibpf kb_due
    vrel
    trig.arm q3, 50, kb_due
    movi r6, 60
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop
    wait
    csrr r8, TRIG_LATE
    csrr r11, IRQ_PENDING
    stw r8, [r0+0x100]
    stw r11, [r0+0x104]
    stw r20, [r0+0x108]
    halt

.org 0x100
.kernel kb_due
    valu.add.w v2, v1, v1
.endkernel

; line 5 spins across the trigger's time
.org 0x414
    movi r21, 20
    loop lp1, r21, hold, hold
    nop
    nop
hold:
    addi r20, r20, 1
    rti

.stim 30 irq 5 1
.stim 31 irq 5 0

.check 0x10100 16
