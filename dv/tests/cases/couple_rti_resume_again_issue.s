; -----------------------------------------------------------------------------
; couple_rti_resume_again_issue.s : loose rti ends a kernel as it resumes
; -----------------------------------------------------------------------------

; Line 0 suspends kb_run at its store packet, and the handler returns to
; again with ESTATUS loose and ESEQ valid. The rti there issues with the
; resume packet (cycle 48 in the model's log) and reads the same EPC, ESTATUS
; and ESEQ, so it ends the kernel and resumes it at the same packet in cycle
; 51. The store issues twice, at two post-modified addresses.
;! trace expect interrupt_entries=1
;! trace expect kernel_resumes=2
;! trace expect kernels_ended=1
;! trace expect returns_checked=2
;! trace expect returns_beside_kernel=1
    movi r1, 0x0400 || movi r2, 0x0001
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, 0x0500
    csrw VA_ADDR1, r4 || movi r5, 0x0123
    vmov.w v1, r3 || movi r50, 0x2
    vmov.w v2, r5 || movi r60, again
    vmov.w v4, r5 || cmp.eq p1, r0, r0
    movi r41, 0x0100 || movi r7, 0x0400
    csrw VA_ADDR0, r7
    ibpf kb_run
    csrw STATUS, r3
    start_l kb_run
spin:
    br spin

; taken once, then p1 is clear
again:
    (p1) rti || cmp.ne p1, r0, r0
    wait
    csrr r8, STATUS
    csrr r9, BCQ_COUNT
    vst.w [va0+0], v2
    vst.w [va0+64], v4
    stw r8, [r41+0]
    stw r9, [r41+4]
    stw r10, [r41+8]
    stw r11, [r41+12]
    halt

.org 0x400
    csrr r10, ESEQ
    csrr r11, CAUSE
    csrw ESTATUS, r50
    csrw EPC, r60
    nop
    nop
    nop
    nop
    rti

.org 0x600
.kernel kb_run
    valu.add.w v3, v1, v1
    nop
    nop
    nop
    nop
    vst.w [va1]+, v1
    valu.add.w v2, v1, v1
    nop
    valu.add.w v4, v1, v1
    nop
.endkernel

.check 0x10100 16
.check 0x40400 128
.check 0x40500 128

.stim 31 irq 0 1
.stim 32 irq 0 0
