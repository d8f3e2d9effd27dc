; -----------------------------------------------------------------------------
; couple_trig_pf_suspend.s : trigger prefetch dropped for a suspended kernel
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0100
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r5, 0x0800
    csrw STATUS, r3 || vmov.w v1, r3
    csrw VA_ADDR0, r5 || vmov.w v2, r0
    vmov.w v3, r0 || vmov.w v4, r0
    vmov.w v5, r0
    start_l kb_main

; kb_trig shares I-Buff entries with kb_main, so its prefetch waits at the head
    trig.arm q0, 0x100000, kb_trig
    movi r6, 40
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop
    wait
    trig.dis q0
    csrr r8, TRIG_LATE
    stw r8, [r0+0x100]
    vst.w [va0+0], v2
    vst.w [va0+64], v5
    halt

.org 0x100
.kernel kb_main
    loop lp0, 20, body, body_end
body:
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
body_end:
    valu.add.w v5, v5, v1
.endkernel

.org 0x180
.kernel kb_trig
    valu.add.w v6, v1, v1
    valu.add.w v7, v1, v1
.endkernel

; the handler returns into kb_main, which must be prefetched again
.org 0x420
    br handler

handler:
    movi r10, 6
    loop lp1, r10, hspin, hspin
    nop
    nop
hspin:
    nop
    rti

.stim 30 irq 8 1
.stim 31 irq 8 0

.check 0x10100 8
.check 0x40800 128
