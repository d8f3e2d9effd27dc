; -----------------------------------------------------------------------------
; couple_rti_resume_epc.s : handler EPC write commits as its rti issues
; -----------------------------------------------------------------------------

; As couple_rti_resume_issue, but the handler's csrw of EPC issues 4 cycles
; before its rti, so it commits in the rti's cycle (43 in the model's log)
; and the rti already returns to cont. The interrupted program's own rti then
; ends the resumed kernel beside its resume packet in cycle 51.
;! trace expect interrupt_entries=1
;! trace expect kernel_resumes=1
;! trace expect kernels_ended=1
;! trace expect returns_checked=2
;! trace expect returns_beside_kernel=1
    movi r1, 0x0400 || movi r2, 0x0001
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, 0x0400
    csrw VA_ADDR0, r4 || movi r5, 0x0123
    vmov.w v1, r3 || movi r50, 0x2
    vmov.w v2, r5 || movi r60, cont
    vmov.w v4, r5 || movi r61, after
    movi r41, 0x0100 || movi r6, 0x0040
    ibpf kb_pop
    csrw STATUS, r3
    start_l kb_pop
spin:
    br spin

; loose mode with IE clear, kb_pop held on its pop
cont:
    csrw ESTATUS, r0
    csrw EPC, r61 || bpush r6
    nop
    nop
    nop
    rti

after:
    csrr r8, STATUS
    csrr r9, BCQ_COUNT
    wait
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
    rti

.org 0x600
.kernel kb_pop
    valu.add.w v3, v1, v1
    nop
    valu.add.w v2, v1, bcq
    valu.add.w v4, v1, v1
    nop
.endkernel

.check 0x10100 16
.check 0x40400 128

.stim 30 irq 0 1
.stim 31 irq 0 0
