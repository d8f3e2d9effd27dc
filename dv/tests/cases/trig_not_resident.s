; -----------------------------------------------------------------------------
; trig_not_resident.s : a trigger whose kernel has not arrived is late
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vrel

; the kernel's prefetch starts at arming and is still copying when it is due
    trig.arm q0, 16, kb_big
    movi r6, 80
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop

; armed again later, it finds the kernel resident and starts
    trig.arm q0, 110, kb_big
    movi r7, 60
    loop lp0, r7, spin2, spin2
    nop
    nop
spin2:
    nop
    wait
    csrr r8, TRIG_LATE
    csrr r9, TRIG_LATE_LO0
    stw r8, [r0+0x100]
    stw r9, [r0+0x104]
    vst.w [va0+0], v2
    halt

.org 0x100
.kernel kb_big
    valu.add.w v2, v1, v1
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    valu.add.w v3, v1, v1
.endkernel

.check 0x10100 8
.check 0x40800 64
