; -----------------------------------------------------------------------------
; trig_halt_cancel.s : a halt between the decision and the first kernel packet
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    ibpf kb_late
    vrel

; the entry decides in cycle 41, and the halt issues in cycle 42, so the
; kernel's first packet never issues
    trig.arm q0, 39, kb_late
    movi r6, 30
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop
    halt

.org 0x100
.kernel kb_late
    valu.add.w v2, v1, v1
.endkernel
