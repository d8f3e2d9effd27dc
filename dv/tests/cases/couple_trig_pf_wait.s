; -----------------------------------------------------------------------------
; couple_trig_pf_wait.s : trigger prefetch waits for the running kernel
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vmov.w v2, r0 || vmov.w v6, r0
    vmov.w v7, r0
    start_l kb_main

; kb_trig shares I-Buff entries with kb_main, so it is copied after kb_main ends
    trig.arm q0, 150, kb_trig
    wait
    vrel
    movi r6, 120
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop
    wait
    csrr r8, TRIG_LATE
    stw r8, [r0+0x100]
    vst.w [va0+0], v2
    vst.w [va0+64], v6
    vst.w [va0+128], v7
    halt

.org 0x100
.kernel kb_main
    loop lp0, 20, body, body_end
body:
    valu.add.w v2, v2, v1
    nop
    nop
body_end:
    nop
.endkernel

.org 0x180
.kernel kb_trig
    valu.add.w v6, v1, v1
    valu.add.w v7, v1, v1
.endkernel

.check 0x10100 8
.check 0x40800 192
