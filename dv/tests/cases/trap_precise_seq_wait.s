; -----------------------------------------------------------------------------
; trap_precise_seq_wait.s : wait beside a DMEM_ALIGN trap in loose mode
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r4, trap_handler || movi r42, 0x3000
    csrw TVEC, r4 || movi r3, 1
    csrw STATUS, r3 || movi r5, 0x55
    csrw ESEQ, r0 || movi r6, 0x66
    ibpf kb_long

; the kernel is resident before the first start_l
    loop lp0, 15, settle, settle_end
settle:
    nop
    nop
settle_end:
    nop

; wait held behind the running kernel, after the trapping load
    movi r60, issued_trial
    start_l kb_long
    nop
    nop
    nop
    nop
    ldw r50, [r42+2]
    wait
    nop
    nop

; wait that issues with the trapping load once the kernel ends
issued_trial:
    csrr r20, STATUS || movi r60, idle_trial
    start_l kb_long
    wait || ldw r51, [r42+2]
    nop
    nop
    nop

; wait with the sequencer idle, after the trapping load
idle_trial:
    csrr r21, STATUS || movi r60, done
    ldw r52, [r42+2]
    wait
    nop
    nop

done:
    csrr r22, STATUS
    wait
    csrr r23, STATUS
    halt

.org 0x100
.kernel kb_long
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
