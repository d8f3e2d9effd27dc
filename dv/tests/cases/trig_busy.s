; -----------------------------------------------------------------------------
; trig_busy.s : a trigger due while the sequencer runs a kernel is late
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    ibpf kb_short
    trig.arm q0, 40, kb_short
    trig.arm q7, 120, kb_short
    start_l kb_long
    wait

; the second entry finds the sequencer idle in loose mode
    vrel
    movi r6, 80
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop
    wait
    csrr r8, TRIG_LATE
    csrr r9, TRIG_LATE_LO0
    csrr r12, TRIG_ARMED
    stw r8, [r0+0x100]
    stw r9, [r0+0x104]
    stw r12, [r0+0x108]
    vst.w [va0+0], v4
    halt

.org 0x100
.kernel kb_long
    loop lp0, 15, body, body_end
body:
    valu.add.w v2, v1, v1
    nop
    nop
body_end:
    valu.add.w v3, v1, v1
.endkernel

.kernel kb_short
    valu.add.w v4, v1, v1
.endkernel

.check 0x10100 16
.check 0x40800 64
