; -----------------------------------------------------------------------------
; couple_trig_pf_before_rti.s : trigger prefetch over a resumed kernel's copy
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0100
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r5, 0x0800
    csrw STATUS, r3 || vmov.w v1, r3
    csrw VA_ADDR0, r5 || vmov.w v2, r0
    vmov.w v3, r0 || vmov.w v4, r0
    vmov.w v5, r0
    start_l kb_main
    wait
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
.org 0x180
.kernel kb_trig
    valu.add.w v6, v1, v1
    valu.add.w v7, v1, v1
.endkernel

; The trigger prefetch waits behind kb_long and removes kb_main from the table,
; so after rti kb_main needs a copy that queues behind the trigger prefetch
.org 0x420
    br handler

handler:
    ibpf kb_long
    trig.arm q0, 100, kb_trig
    nop
    nop
    nop
    nop
    nop
    nop
    rti

.stim 30 irq 8 1
.stim 31 irq 8 0

.check 0x10100 8
.check 0x40800 128
