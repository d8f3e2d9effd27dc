; -----------------------------------------------------------------------------
; trig_past.s : a trigger armed for a time already past is late at once
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    ibpf kb_late
    vrel

; the time is 40 and counting when the entries decide for the first time
    trig.arm q1, 5, kb_late
    trig.arm q2, 0x0100000000, kb_late
    movi r6, 30
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop
    trig.dis q2
    nop
    nop
    nop
    nop
    wait
    csrr r7, TRIG_ARMED
    csrr r8, TRIG_LATE
    csrr r9, TRIG_LATE_LO1
    csrr r10, TRIG_LATE_HI1
    csrr r11, IRQ_PENDING
    csrr r12, TRIG_TIME_HI2
    stw r7, [r0+0x100]
    stw r8, [r0+0x104]
    stw r9, [r0+0x108]
    stw r10, [r0+0x10c]
    stw r11, [r0+0x110]
    stw r12, [r0+0x114]
    halt

.org 0x100
.kernel kb_late
    valu.add.w v2, v1, v1
.endkernel

.stim 0 time 28 1

.check 0x10100 24
