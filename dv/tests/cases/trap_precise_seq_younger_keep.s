; -----------------------------------------------------------------------------
; trap_precise_seq_younger_keep.s : resuming rti after a trapping load
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 1
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, trap_handler
    csrw TVEC, r4 || movi r42, 0x3000
    csrw STATUS, r3 || movi r5, 0x55
    csrw ESEQ, r0 || movi r6, 0x66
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

; ESEQ goes back unchanged, so each rti would resume the kernel
.org 0x400
    csrr r10, EPC
    csrr r11, ESTATUS || movi r60, rti_second
    csrr r12, ESEQ
    csrw ESEQ, r12
    nop
    nop
    nop
    nop
    ldw r50, [r42+2]
    rti
    nop
    nop
    nop

rti_second:
    csrw EPC, r10 || movi r60, rti_last
    csrw ESTATUS, r11
    nop
    nop
    nop
    ldw r51, [r42+2]
    nop
    rti
    nop
    nop
    nop

rti_last:
    csrw EPC, r10
    csrw ESTATUS, r11
    nop
    nop
    nop
    rti

; the trap returns with ESTATUS as the trap wrote it, which keeps the
; kernel suspended
trap_handler:
    csrr r30, ESTATUS
    csrr r31, STATUS
    csrr r32, ESEQ
    csrr r33, CAUSE
    csrw EPC, r60
    nop
    nop
    nop
    nop
    rti

.stim 107 irq 0 1
.stim 108 irq 0 0
