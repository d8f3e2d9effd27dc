; -----------------------------------------------------------------------------
; trace_rti_cancelled_resume.s : trapped rti that would swap kernels
; -----------------------------------------------------------------------------

; An rti to loose mode with ESEQ naming kb_resume issues with a misaligned
; load in its own packet while kb_long runs. The rti ends kb_long and
; resumes kb_resume, whose packet in the last cycle before the boundary the
; trap cancels with the rti. The ENTRY undoes the RETURN, and the rti of the
; trap handler resumes kb_resume again, because ESEQ still names it.
;! trace expect precise_entries=1
;! trace expect returns_checked=2
;! trace expect kernel_resumes=2
.apb 0x004 0

    movi r4, trap_handler || movi r42, 0x0102
    csrw TVEC, r4 || movi r3, 1
    movi r50, 0x2 || movi r60, after
    movi r51, 0x4e41
    movhi r51, 0x3200
    vmov.w v1, r3 || movi r41, 0x0100
    ibpf kb_long
    ibpf kb_resume
    csrw ESTATUS, r50 || movi r40, 0
    csrw EPC, r60
    csrw ESEQ, r51
    nop
    nop
    nop
    start_l kb_long
    nop
    nop
    nop
    nop
    rti || ldw r52, [r42+0]
    nop

after:
    csrr r8, STATUS
    wait
    csrr r9, STATUS
    stw r8, [r41+0]
    stw r9, [r41+4]
    stw r40, [r41+8]
    stw r30, [r41+12]
    halt

trap_handler:
    csrr r30, CAUSE || addi r40, r40, 1
    csrw EPC, r60
    nop
    nop
    nop
    nop
    rti

.org 0x600
.kernel kb_long
    loop lp0, 8, kbody, kend
    nop
kbody:
    valu.add.w v2, v1, v1
    nop
    nop
kend:
    nop
    valu.add.w v3, v1, v1
.endkernel

.org 0x640
.kernel kb_resume
    valu.add.w v4, v1, v1
    nop
    valu.add.w v5, v1, v1
    nop
.endkernel

.check 0x10100 16
