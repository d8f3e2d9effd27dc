; -----------------------------------------------------------------------------
; trap_precise_seq_startl.s : start_l cancelled by a DMEM_ALIGN trap
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r4, trap_handler || movi r42, 0x3000
    csrw TVEC, r4 || movi r3, 1
    csrw STATUS, r3 || movi r5, 0x55
    csrw ESEQ, r0 || movi r6, 0x66
    ibpf kb_short

; the kernel is resident before the first start_l
    loop lp0, 10, settle, settle_end
settle:
    nop
    nop
settle_end:
    nop

; tight start in the trapping packet
    movi r60, tight_next
    start_l kb_short || ldw r50, [r42+2]
    nop
    nop
    nop

; tight start in the packet after it
tight_next:
    csrr r20, STATUS || movi r60, loose_same
    ldw r51, [r42+2]
    start_l kb_short
    nop
    nop

; loose start in the trapping packet
loose_same:
    csrr r21, STATUS || movi r60, loose_next
    vrel
    start_l kb_short || ldw r52, [r42+2]
    nop
    nop
    nop

; loose start in the packet after it
loose_next:
    csrr r22, STATUS || movi r60, done
    ldw r53, [r42+2]
    start_l kb_short
    nop
    nop

done:
    csrr r23, STATUS
    wait
    csrr r24, STATUS
    halt

.org 0x100
.kernel kb_short
    vmov.w v2, r5
    vmov.w v3, r6
    vmov.w v4, r5
    vmov.w v5, r6
    vmov.w v6, r5
    vmov.w v7, r6
    vmov.w v2, r6
    vmov.w v3, r5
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
