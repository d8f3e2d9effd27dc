; -----------------------------------------------------------------------------
; trace_rti_nested_suspended.s : nested tight rti keeps the suspended kernel
; -----------------------------------------------------------------------------

; Line 6 suspends kb_count, saves its state and sets IE, and line 1 nests.
; The nested rti restores tight mode, so kb_count stays suspended through its
; RETURN and a SYNC, and resumes only at the rti of line 6.
;! trace expect interrupt_entries=2
;! trace expect returns_checked=2
;! trace expect kernel_resumes=1
.apb 0xa04 24

    movi r1, 0x0400 || movi r2, 0x0042
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r41, 0x0100
    csrw STATUS, r3 || movi r5, 0x0800
    vmov.w v1, r3 || vmov.w v2, r0
    vmov.w v3, r0 || vmov.w v4, r0
    vmov.w v5, r0 || csrw VA_ADDR0, r5
    start_l kb_count
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v5
    stw r13, [r41+0]
    stw r14, [r41+4]
    stw r20, [r41+8]
    stw r21, [r41+12]
    halt

.org 0x100
.kernel kb_count
    loop lp0, 12, body, body_end
body:
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
body_end:
    valu.add.w v5, v5, v1
.endkernel

; line 1
.org 0x404
    csrr r20, ESTATUS
    csrr r21, ESEQ
    nop
    rti

; line 6
.org 0x418
    csrr r10, EPC
    csrr r11, ESTATUS
    csrr r12, ESEQ
    br outer

outer:
    csrw STATUS, r3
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
    csrw STATUS, r0
    nop
    nop
    nop
    csrr r13, STATUS
    csrw EPC, r10
    csrw ESTATUS, r11
    csrw ESEQ, r12
    csrr r14, STATUS
    nop
    nop
    rti

.stim 20 irq 6 1
.stim 21 irq 6 0
.stim 36 irq 1 1
.stim 37 irq 1 0

.check 0x10100 16
.check 0x40800 128
