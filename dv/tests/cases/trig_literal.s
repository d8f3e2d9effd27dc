; -----------------------------------------------------------------------------
; trig_literal.s : the literal-time form with the time above 32 bits
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    movi r4, 0x0100 || movi r5, 0x0003
    ibpf kb_chest
    vrel
    trig.arm q0, 0x1_0000, kb_chest
    trig.arm q6, r4, kb_chest
    movi r6, 60
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop
    wait
    csrr r7, TRIG_TIME_LO0
    csrr r8, TRIG_TIME_HI0
    csrr r9, TRIG_DESC0
    csrr r10, TRIG_TIME_HI6
    csrr r11, TRIG_DESC6
    stw r7, [r0+0x100]
    stw r8, [r0+0x104]
    stw r9, [r0+0x108]
    stw r10, [r0+0x10c]
    stw r11, [r0+0x110]
    vst.w [va0+0], v2
    halt

.org 0x100
.kernel kb_chest
    valu.add.w v2, v1, v1
    nop
    nop
.endkernel

.stim 0 time fff0 1

.check 0x10100 24
.check 0x40800 64
