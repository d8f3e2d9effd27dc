; -----------------------------------------------------------------------------
; trig_tight_late.s : a trigger due in tight mode is late and starts nothing
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    ibpf kb_tight
    trig.arm q4, 40, kb_tight
    movi r6, 15
    loop lp0, r6, spin, spin_end
    nop
    nop
spin:
    valu.add.w v3, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v6, v1, v1
spin_end:
    valu.add.w v7, v1, v1
    csrr r8, TRIG_LATE
    csrr r9, TRIG_LATE_LO4
    csrr r11, IRQ_PENDING
    csrr r12, TRIG_ARMED
    stw r8, [r0+0x100]
    stw r9, [r0+0x104]
    stw r11, [r0+0x108]
    stw r12, [r0+0x10c]
    halt

.org 0x100
.kernel kb_tight
    valu.add.w v2, v1, v1
.endkernel

.check 0x10100 16
