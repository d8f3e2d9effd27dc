; -----------------------------------------------------------------------------
; trap_precise_seq_irq_rti.s : interrupt taken as a loose-mode rti commits
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 7
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r43, 0x0800
    csrw STATUS, r3 || movi r5, 0x55
    csrw ESEQ, r0 || movi r6, 0x66
    movi r44, 2 || movi r7, 0
    ibpf kb_moves

; the kernel is resident before start_l
    loop lp0, 30, settle, settle_end
settle:
    nop
    nop
settle_end:
    nop

    start_l kb_moves
    loop lp0, 40, spin, spin_end
spin:
    addi r7, r7, 1
    nop
spin_end:
    nop
    wait
    csrr r8, STATUS
    halt

.org 0x100
.kernel kb_moves
    vmov.w v2, r3
    vmov.w v3, r5
    vmov.w v4, r6
    vmov.w v5, r3
    vmov.w v6, r5
    vmov.w v7, r6
    vmov.w v2, r3
    vmov.w v3, r5
    vmov.w v4, r6
    vmov.w v5, r3
    vmov.w v6, r5
    vmov.w v7, r6
    vmov.w v2, r3
    vmov.w v3, r5
    vmov.w v4, r6
    vmov.w v5, r3
    vmov.w v6, r5
    vmov.w v7, r6
    vmov.w v2, r3
    vmov.w v3, r5
    vmov.w v4, r6
    vmov.w v5, r3
    vmov.w v6, r5
    vmov.w v7, r6
    vmov.w v2, r3
    vmov.w v3, r5
    vmov.w v4, r6
    vmov.w v5, r3
    vmov.w v6, r5
    vmov.w v7, r6
    vmov.w v2, r3
    vmov.w v3, r5
    vmov.w v4, r6
    vmov.w v5, r3
    vmov.w v6, r5
    vmov.w v7, r6
    vmov.w v2, r3
    vmov.w v3, r5
    vmov.w v4, r6
    vmov.w v5, r3
    vmov.w v6, r5
    vmov.w v7, r6
    vmov.w v2, r3
    vmov.w v3, r5
    vmov.w v4, r6
    vmov.w v5, r3
    vmov.w v6, r5
    vmov.w v7, r6
    vmov.w v2, r3
    vmov.w v3, r5
    vmov.w v4, r6
    vmov.w v5, r3
    vmov.w v6, r5
    vmov.w v7, r6
    vmov.w v2, r3
    vmov.w v3, r5
    vmov.w v4, r6
    vmov.w v5, r3
    vmov.w v6, r5
    vmov.w v7, r6
.endkernel

.org 0x400
    br resume_line
.org 0x404
    br nested_line
.org 0x408
    br drop_line

; line 1 pends while IE is clear and is taken as the rti restores it
resume_line:
    csrr r10, ESTATUS
    csrr r11, ESEQ
    csrw IRQ_SET, r44
    nop
    nop
    nop
    nop
    rti

; the same with the valid bit of ESEQ clear, so the rti drops the kernel
drop_line:
    csrr r12, ESTATUS
    csrr r13, ESEQ
    xor r14, r13, r43
    csrw ESEQ, r14
    csrw IRQ_SET, r44
    nop
    nop
    nop
    nop
    rti

nested_line:
    csrr r20, ESTATUS
    csrr r21, ESEQ
    csrr r22, EPC
    csrr r23, STATUS
    nop
    nop
    csrr r24, ESTATUS
    rti

.stim 107 irq 0 1
.stim 108 irq 0 0
.stim 160 irq 2 1
.stim 161 irq 2 0
