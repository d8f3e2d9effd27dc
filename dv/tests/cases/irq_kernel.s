; -----------------------------------------------------------------------------
; irq_kernel.s : an interrupt suspends a running kernel and rti resumes it
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0010
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r41, 0x0100
    csrw STATUS, r3 || movi r5, 0x0800
    vmov.w v1, r3 || vmov.w v2, r0
    vmov.w v5, r3 || vmov.w v3, r0
    vmov.w v4, r0
    csrw VA_ADDR0, r5 || movi r6, 0x0003
    vmov.w v10, r6 || movi r7, 0
    start_l kb_count
    addi r7, r7, 1
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v11
    vst.w [va0+128], v3
    vst.w [va0+192], v4
    vst.w [va0+256], v5
    halt

; the kernel adds 1 to v2 to v5 ten times each
.org 0x100
.kernel kb_count
    loop lp0, 10, body, body_end
body:
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
body_end:
    valu.add.w v5, v5, v1
.endkernel

; line 4 runs tight-mode vector work of its own and waits for it
.org 0x410
    csrr r10, CAUSE
    csrr r11, EPC
    csrr r12, ESTATUS
    csrr r13, ESEQ
    valu.add.w v11, v10, v10
    wait
    csrr r14, STATUS
    stw r10, [r41+0]
    stw r11, [r41+4]
    stw r12, [r41+8]
    stw r13, [r41+12]
    stw r14, [r41+16]
    rti

.stim 37 irq 4 1
.stim 38 irq 4 0

.check 0x10100 24
.check 0x40800 320
