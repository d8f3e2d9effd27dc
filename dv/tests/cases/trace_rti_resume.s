; -----------------------------------------------------------------------------
; trace_rti_resume.s : rti resumes a kernel suspended inside its loop
; -----------------------------------------------------------------------------

; Line 3 suspends kb_loop in its loop, and the handler returns with the
; ESTATUS and ESEQ of the entry. The kernel resumes at its saved packet with
; SLP0 as it was, and its later atoms and positions count from the RETURN.
;! trace expect interrupt_entries=1
;! trace expect kernel_resumes=1
;! trace expect returns_checked=1
    movi r1, 0x0400 || movi r2, 0x0008
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r41, 0x0100
    csrw STATUS, r3 || vmov.w v1, r3
    movi r40, 0 || movi r7, 0
    start_l kb_loop
    addi r7, r7, 1
    addi r7, r7, 1
    wait
    csrr r8, STATUS
    stw r7, [r41+0]
    stw r40, [r41+4]
    stw r8, [r41+8]
    stw r10, [r41+12]
    halt

.org 0x40c
    csrr r10, ESEQ || addi r40, r40, 1
    nop
    nop
    rti

.org 0x600
.kernel kb_loop
    loop lp0, 10, kbody, kend
    nop
kbody:
    valu.add.w v2, v1, v1
    nop
    nop
kend:
    nop
    valu.add.w v3, v1, v1
.endkernel

.check 0x10100 16

.stim 30 irq 3 1
.stim 31 irq 3 0
