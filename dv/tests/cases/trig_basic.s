; -----------------------------------------------------------------------------
; trig_basic.s : triggered kernels start 4 cycles after the time is reached
; -----------------------------------------------------------------------------

    movi r1, 0x0001 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    movi r4, 90 || movi r5, 0
    trig.arm q0, 60, kb_chest
    trig.arm q3, r4, kb_chest, 3
    vrel

; the SU waits in loose mode for both kernels, then joins
    movi r6, 100
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop
    nop
    wait
    csrr r7, TRIG_ARMED
    csrr r8, TRIG_LATE
    vst.w [va0+0], v2
    stw r7, [r0+0x100]
    stw r8, [r0+0x104]
    halt

.org 0x100
.kernel kb_chest
    valu.add.w v2, v1, v1
    nop
    nop
    nop
    valu.add.w v2, v2, v1
.endkernel

.check 0x10100 8
.check 0x40800 64
