; -----------------------------------------------------------------------------
; trig_time_steps.s : system time stepping by 2, holding and jumping
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    ibpf kb_a
    ibpf kb_b
    ibpf kb_c
    vrel

; an odd time crossed by steps of 2, a time reached as it starts to hold,
; and a time inside a jump
    trig.arm q0, 101, kb_a
    trig.arm q1, 0x1000, kb_b
    trig.arm q2, 0x1800, kb_c
    movi r6, 90
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop

; armed while the time holds at its value, so late at once
    trig.arm q3, 0x1000, kb_a
    movi r7, 40
    loop lp0, r7, spin2, spin2
    nop
    nop
spin2:
    nop
    wait
    csrr r8, TRIG_LATE
    csrr r9, TRIG_LATE_LO3
    stw r8, [r0+0x100]
    stw r9, [r0+0x104]
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v4
    halt

.org 0x100
.kernel kb_a
    valu.add.w v2, v1, v1
.endkernel

.kernel kb_b
    valu.add.w v3, v1, v1
.endkernel

.kernel kb_c
    valu.add.w v4, v1, v1
.endkernel

.stim 0 time 0 2
.stim 100 time 1000 0
.stim 120 time 2000 1

.check 0x10100 8
.check 0x40800 192
