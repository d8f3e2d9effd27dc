; -----------------------------------------------------------------------------
; irq_rti_refetch.s : rti into a suspended kernel that is no longer resident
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
    vst.w [va0+0], v2
    vst.w [va0+64], v5
    halt

.org 0x100
.kernel kb_main
    loop lp0, 10, body, body_end
body:
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
body_end:
    valu.add.w v5, v5, v1
.endkernel

; four other kernels fill the table of resident kernels
.org 0x120
.kernel kb_1
    nop
.endkernel
.kernel kb_2
    nop
.endkernel
.kernel kb_3
    nop
.endkernel
.kernel kb_4
    nop
.endkernel

; line 8 prefetches them and gives them time to arrive
.org 0x420
    br handler

handler:
    ibpf kb_1
    ibpf kb_2
    ibpf kb_3
    ibpf kb_4
    movi r10, 12
    loop lp1, r10, spin, spin
    nop
    nop
spin:
    nop
    csrr r11, STATUS
    nop
    stw r11, [r0+0x100]
    rti

.stim 30 irq 8 1
.stim 31 irq 8 0

.check 0x10100 8
.check 0x40800 128
