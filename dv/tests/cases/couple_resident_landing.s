; -----------------------------------------------------------------------------
; couple_resident_landing.s : a kernel landing under a later copy is refused
; -----------------------------------------------------------------------------

    movi r1, 3 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vmov.w v2, r0 || vmov.w v3, r0
    vmov.w v4, r0
    vrel

; The trigger prefetch of kb_k is read 6 to 8 cycles after trig.arm. The ibpf
; is accepted with the last of those reads and lands 3 cycles later, when the
; entry falls due, so kb_k must not be resident for the start.
    trig.arm q0, 17, kb_k
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    ibpf kb_k, 1
    movi r6, 12
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop

; kb_k is copied again for start_l and runs once
    start_l kb_k
    wait
    csrr r8, TRIG_LATE
    stw r8, [r0+0x100]
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v4
    halt

.org 0x106
.kernel kb_k
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
.endkernel

.check 0x10100 8
.check 0x40800 192
