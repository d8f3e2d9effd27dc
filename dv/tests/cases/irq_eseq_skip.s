; -----------------------------------------------------------------------------
; irq_eseq_skip.s : a handler moves the resume packet of a suspended kernel
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0010
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r41, 0x0100
    csrw STATUS, r3 || movi r5, 0x0800
    vmov.w v1, r3 || vmov.w v2, r0
    vmov.w v3, r0 || vmov.w v4, r0
    vmov.w v5, r0
    csrw VA_ADDR0, r5
    start_l kb_forty
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v4
    vst.w [va0+192], v5
    halt

; the kernel adds 1 to v2 to v5 in turn, 10 times each
.org 0x100
.kernel kb_forty
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
    valu.add.w v5, v5, v1
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
    valu.add.w v5, v5, v1
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
    valu.add.w v5, v5, v1
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
    valu.add.w v5, v5, v1
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
    valu.add.w v5, v5, v1
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
    valu.add.w v5, v5, v1
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
    valu.add.w v5, v5, v1
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
    valu.add.w v5, v5, v1
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
    valu.add.w v5, v5, v1
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
    valu.add.w v5, v5, v1
.endkernel

; line 4 skips 10 packets of the suspended kernel
.org 0x410
    csrr r10, ESEQ
    addi r11, r10, 10
    csrw ESEQ, r11
    nop
    nop
    nop
    csrr r12, ESEQ
    stw r10, [r41+0]
    stw r12, [r41+4]
    rti

.stim 60 irq 4 1
.stim 61 irq 4 0

.check 0x10100 8
.check 0x40800 256
