; -----------------------------------------------------------------------------
; trap_precise_seq_rti_drop.s : dropping rti cancelled by a DMEM_ALIGN trap
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 1
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, trap_handler
    csrw TVEC, r4 || movi r42, 0x3000
    csrw STATUS, r3 || movi r5, 0x55
    csrw ESEQ, r0 || movi r6, 0x66
    movi r43, 0x0800
    ibpf kb_moves

; the kernel is resident before start_l
    loop lp0, 30, settle, settle_end
settle:
    nop
    nop
settle_end:
    nop

    start_l kb_moves
    addi r7, r0, 1
    addi r7, r7, 1
    wait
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

; line 0 clears the valid bit of ESEQ, so the rti would drop the kernel
.org 0x400
    csrr r10, ESEQ
    xor r11, r10, r43
    csrw ESEQ, r11
    nop
    nop
    nop
    nop
    rti || ldw r50, [r42+2]
    nop
    nop
    nop

trap_handler:
    csrr r30, ESTATUS
    csrr r31, STATUS
    csrr r32, ESEQ
    csrr r33, CAUSE
    halt

; start_l issues in cycle 102 and line 0 rises 6 cycles later
.stim 108 irq 0 1
.stim 109 irq 0 0
