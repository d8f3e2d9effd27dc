; -----------------------------------------------------------------------------
; couple_rti_resume_again_hold.s : loose rti ends a kernel held as it resumes
; -----------------------------------------------------------------------------

; Line 0 suspends kb_pop while its third packet holds on an empty pop, and
; the handler returns to again with ESTATUS loose and ESEQ valid. The rti
; there issues in the cycle in which the resume packet is due (47 in the
; model's log), ends the kernel and resumes it at the same packet. The packet
; holds again until the push after the rti commits in cycle 55.
;! trace expect interrupt_entries=1
;! trace expect kernel_resumes=2
;! trace expect kernels_ended=1
;! trace expect returns_checked=2
    movi r1, 0x0400 || movi r2, 0x0001
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, 0x0500
    csrw VA_ADDR1, r4 || movi r5, 0x0123
    vmov.w v1, r3 || movi r50, 0x2
    vmov.w v2, r5 || movi r60, again
    vmov.w v4, r5 || cmp.eq p1, r0, r0
    movi r41, 0x0100 || movi r7, 0x0400
    movi r6, 0x0040
    csrw VA_ADDR0, r7
    ibpf kb_pop
    csrw STATUS, r3
    start_l kb_pop
spin:
    br spin

; taken once, then p1 is clear
again:
    (p1) rti || cmp.ne p1, r0, r0
    bpush r6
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
.kernel kb_pop
    valu.add.w v3, v1, v1
    nop
    valu.add.w v2, v1, bcq
    valu.add.w v4, v1, v1
    nop
.endkernel

.check 0x10100 16
.check 0x40400 128
.check 0x40500 128

.stim 30 irq 0 1
.stim 31 irq 0 0
