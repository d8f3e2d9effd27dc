; -----------------------------------------------------------------------------
; couple_rti_resume_again_decode.s : loose rti discards a resume packet
; -----------------------------------------------------------------------------

; Line 0 suspends kb_bad at a packet with a reserved V0 opcode beside a
; store, and the handler returns to again with ESTATUS loose and ESEQ valid.
; The rti there issues in the cycle in which that packet is due (50 in the
; model's log), so the packet is discarded without a trap, and the kernel
; resumes at it again. It then raises ILLEGAL in cycle 53, whose handler
; finds the kernel ended. The store never lands.
;! trace expect interrupt_entries=1
;! trace expect kernel_resumes=2
;! trace expect kernels_ended=1
;! trace expect returns_checked=2
;! trace expect trap_entries=1
.apb 0x004 0

    movi r1, 0x0400 || movi r2, 0x0001
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, 0x0500
    csrw VA_ADDR1, r4 || movi r5, 0x0123
    vmov.w v1, r3 || movi r50, 0x2
    vmov.w v2, r5 || movi r60, again
    vmov.w v4, r5 || cmp.eq p1, r0, r0
    movi r41, 0x0100 || movi r7, 0x0400
    movi r8, trap_handler
    csrw TVEC, r8
    csrw VA_ADDR0, r7
    ibpf kb_bad
    csrw STATUS, r3
    start_l kb_bad
spin:
    br spin

; taken once, then p1 is clear
again:
    (p1) rti || cmp.ne p1, r0, r0
    nop
    nop
    halt

trap_handler:
    csrr r12, CAUSE
    csrr r13, EPC
    csrr r14, ESTATUS
    csrr r15, STATUS
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v4
    stw r10, [r41+0]
    stw r11, [r41+4]
    stw r12, [r41+8]
    stw r13, [r41+12]
    stw r14, [r41+16]
    stw r15, [r41+20]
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
.kernel kb_bad
    valu.add.w v3, v1, v1
    nop
    nop
    nop
    nop
    raw.v0 0x94000000 || vst.w [va1]+, v1
    valu.add.w v2, v1, v1
    nop
    valu.add.w v4, v1, v1
    nop
.endkernel

.check 0x10100 24
.check 0x40400 128
.check 0x40500 128

.stim 33 irq 0 1
.stim 34 irq 0 0
