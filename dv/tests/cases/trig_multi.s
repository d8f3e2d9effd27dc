; -----------------------------------------------------------------------------
; trig_multi.s : of entries due in one cycle the lowest starts, the others are late
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    ibpf kb_a
    ibpf kb_b
    vrel
    trig.arm q5, 60, kb_b
    trig.arm q2, 60, kb_a
    trig.arm q6, 60, kb_b
    movi r6, 70
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop
    wait
    csrr r8, TRIG_LATE
    csrr r9, TRIG_LATE_LO5
    csrr r10, TRIG_LATE_LO6
    csrr r11, IRQ_PENDING
    stw r8, [r0+0x100]
    stw r9, [r0+0x104]
    stw r10, [r0+0x108]
    stw r11, [r0+0x10c]
    vst.w [va0+0], v2
    halt

.org 0x100
.kernel kb_a
    valu.add.w v2, v1, v1
.endkernel

.kernel kb_b
    valu.sub.w v2, v1, v1
.endkernel

.check 0x10100 16
.check 0x40800 64
