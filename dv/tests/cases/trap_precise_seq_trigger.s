; -----------------------------------------------------------------------------
; trap_precise_seq_trigger.s : trigger due around a DMEM_ALIGN trap boundary
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r4, trap_handler || movi r42, 0x3000
    csrw TVEC, r4 || movi r3, 1
    csrw STATUS, r3 || movi r5, 0x55
    csrw ESEQ, r0 || movi r6, 0x66
    ibpf kb_trig

; the kernel is resident before the first entry falls due
    loop lp0, 10, settle, settle_end
settle:
    nop
    nop
settle_end:
    nop

    vrel

; i_sys_time counts cycles from the run cycle, so every armed time below is
; tied to the issue cycle of its trial's load and moves with any packet added
; above it

; first kernel packet one cycle ahead of the faulting load
    movi r60, trial1
    trig.arm q0, 49, kb_trig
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
    ldw r50, [r42+2]
    nop
    nop
    nop

; first kernel packet beside the faulting load
trial1:
    csrr r20, STATUS
    movi r60, trial2
    trig.arm q1, 83, kb_trig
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
    ldw r51, [r42+2]
    nop
    nop
    nop

; first kernel packet in the last cycle ahead of the boundary
trial2:
    csrr r21, STATUS
    movi r60, trial3
    trig.arm q2, 119, kb_trig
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
    ldw r52, [r42+2]
    nop
    nop
    nop

; first kernel packet due just after the boundary
trial3:
    csrr r22, STATUS
    movi r60, trial4
    trig.arm q3, 153, kb_trig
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
    ldw r53, [r42+2]
    nop
    nop
    nop

; entry due in the boundary cycle
trial4:
    csrr r23, STATUS
    movi r60, done
    trig.arm q4, 187, kb_trig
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
    ldw r54, [r42+2]
    nop
    nop
    nop

done:
    csrr r24, STATUS
    csrr r25, TRIG_LATE
    wait
    halt

.org 0x100
.kernel kb_trig
    vmov.w v2, r5
    vmov.w v3, r6
    vmov.w v4, r5
    vmov.w v5, r6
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
