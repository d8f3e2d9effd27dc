; -----------------------------------------------------------------------------
; irq_eseq_other.s : a handler resumes another kernel than the one it suspended
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0010
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r41, 0x0100
    csrw STATUS, r3 || movi r5, 0x0800
    vmov.w v1, r3 || vmov.w v2, r0
    vmov.w v3, r0 || vmov.w v4, r0
    vmov.w v5, r0 || vmov.w v6, r0
    vmov.w v7, r0 || vmov.w v8, r0
    vmov.w v9, r0
    csrw VA_ADDR0, r5
    ibpf kb_other
    start_l kb_forty
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v4
    vst.w [va0+192], v5
    vst.w [va0+256], v6
    vst.w [va0+320], v7
    vst.w [va0+384], v8
    vst.w [va0+448], v9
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

; I-Buff entries 64 to 75, clear of kb_forty
.org 0x240
.kernel kb_other
    valu.add.w v6, v6, v1
    valu.add.w v7, v7, v1
    valu.add.w v8, v8, v1
    valu.add.w v9, v9, v1
    valu.add.w v6, v6, v1
    valu.add.w v7, v7, v1
    valu.add.w v8, v8, v1
    valu.add.w v9, v9, v1
    valu.add.w v6, v6, v1
    valu.add.w v7, v7, v1
    valu.add.w v8, v8, v1
    valu.add.w v9, v9, v1
.endkernel

; line 4 resumes kb_other (0x240, 12 packets) at packet 0x243 in place of the
; suspended kernel
.org 0x410
    csrr r10, ESEQ || movi r11, 0xca43
    movhi r11, 0x1200
    csrw ESEQ, r11
    nop
    nop
    nop
    csrr r12, ESEQ
    stw r10, [r41+0]
    stw r12, [r41+4]
    rti

.stim 74 irq 4 1
.stim 75 irq 4 0

.check 0x10100 8
.check 0x40800 512
