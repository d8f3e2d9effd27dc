; -----------------------------------------------------------------------------
; couple_trig_pf_startl.s : trigger prefetch over a held start_l's kernel
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vmov.w v2, r0 || vmov.w v3, r0
    vmov.w v6, r0 || vmov.w v7, r0

; The trigger prefetch waits behind kb_long, and kb_main's request queues
; behind it while start_l holds, so the prefetch is dropped at the head
    ibpf kb_long
    trig.arm q0, 0x100000, kb_trig
    nop
    nop
    nop
    nop
    nop
    start_l kb_main
    wait
    trig.dis q0
    csrr r8, TRIG_ARMED
    stw r8, [r0+0x100]
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v6
    halt

.org 0x100
.kernel kb_main
    loop lp0, 4, body, body_end
body:
    valu.add.w v2, v2, v1
    nop
    nop
body_end:
    valu.add.w v3, v3, v1
.endkernel

.org 0x140
.kernel kb_long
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
.endkernel

; kb_trig shares I-Buff entries with kb_main
.org 0x181
.kernel kb_trig
    valu.add.w v6, v1, v1
    valu.add.w v7, v1, v1
.endkernel

.check 0x10100 8
.check 0x40800 192
