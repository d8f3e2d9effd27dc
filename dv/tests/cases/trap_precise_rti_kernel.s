; -----------------------------------------------------------------------------
; trap_precise_rti_kernel.s : loose-mode rti cancelled by a precise trap
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 0x0030
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r41, 0x0100
    csrw STATUS, r3 || movi r5, 0x0800
    vmov.w v1, r3 || vmov.w v2, r0
    vmov.w v5, r3 || vmov.w v3, r0
    vmov.w v4, r0 || movi r4, trap_handler
    csrw VA_ADDR0, r5 || movi r42, 0x0102
    csrw TVEC, r4 || movi r40, 0
    movi r7, 0 || movi r61, 0x0140
    start_l kb_count
    addi r7, r7, 1
    wait
    csrr r8, STATUS
    vst.w [va0+0], v2 || stw r8, [r41+0x60]
    vst.w [va0+64], v3 || stw r40, [r41+0x64]
    vst.w [va0+128], v4
    vst.w [va0+192], v5
    halt

.org 0x100
.kernel kb_count
    loop lp0, 30, body, body_end
body:
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
body_end:
    valu.add.w v5, v5, v1
.endkernel

.org 0x410
    br line4
.org 0x414
    br line5

; the rti would resume the kernel
line4:
    csrr r10, EPC || addi r40, r40, 16
    csrr r11, ESTATUS || movi r60, line4_resume
    csrr r12, ESEQ || stw r10, [r41+0]
    csrr r13, STATUS || stw r11, [r41+4]
    stw r12, [r41+8]
    stw r13, [r41+12]
    rti || stw r5, [r42+0]
    nop

line4_resume:
    csrr r14, STATUS
    csrw EPC, r10 || stw r14, [r41+16]
    csrw ESTATUS, r11
    nop
    nop
    nop
    rti

; with the valid bit of ESEQ clear the rti would drop the kernel
line5:
    csrr r15, EPC || addi r40, r40, 256
    csrr r16, ESTATUS || movi r60, line5_resume
    csrr r17, ESEQ || stw r15, [r41+0x20]
    csrr r18, STATUS || stw r16, [r41+0x24]
    csrw ESEQ, r0 || stw r17, [r41+0x28]
    stw r18, [r41+0x2c]
    nop
    nop
    rti || ldw r50, [r42+0]
    nop

line5_resume:
    csrr r19, STATUS
    csrw EPC, r15 || stw r19, [r41+0x30]
    csrw ESTATUS, r16
    csrw ESEQ, r17
    nop
    nop
    nop
    rti

trap_handler:
    csrr r30, STATUS || addi r40, r40, 1
    csrr r31, ESTATUS || stw r30, [r61+0]
    csrr r32, EPC || stw r31, [r61+4]
    csrr r33, ESEQ || stw r32, [r61+8]
    csrw EPC, r60 || stw r33, [r61+12]
    addi r61, r61, 16
    nop
    nop
    rti

.stim 30 irq 4 1
.stim 31 irq 4 0
.stim 100 irq 5 1
.stim 101 irq 5 0

.check 0x10100 0x68
.check 0x40800 256
