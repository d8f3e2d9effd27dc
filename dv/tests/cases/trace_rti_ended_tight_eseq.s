; -----------------------------------------------------------------------------
; trace_rti_ended_tight_eseq.s : tight rti with ESEQ valid after a kernel
; -----------------------------------------------------------------------------

; The line 3 handler waits for kb_short and returns with ESTATUS.MODE tight
; and ESEQ naming kb_resume. The sequencer stays idle in tight mode, and the
; RETURN places the handler's kernel.
;! trace expect returns_checked=1
    movi r1, 0x0400 || movi r2, 0x0008
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r6, 40
    movi r50, 0x1 || movi r51, 0x4e41
    movhi r51, 0x3200
    ibpf kb_short
    ibpf kb_resume
    csrw STATUS, r3 || vmov.w v1, r3
    movi r41, 0x0100 || movi r40, 0
    movi r7, 0
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    addi r7, r7, 1
    csrr r8, STATUS
    wait
    stw r7, [r41+0]
    stw r40, [r41+4]
    stw r8, [r41+8]
    stw r0, [r41+12]
    halt

.org 0x40c
    start_l kb_short || addi r40, r40, 1
    wait
    csrw ESTATUS, r50
    csrw ESEQ, r51
    nop
    nop
    nop
    nop
    rti

.org 0x600
.kernel kb_short
    valu.add.w v2, v1, v1
    nop
    valu.add.w v3, v1, v1
    nop
.endkernel

.org 0x640
.kernel kb_resume
    valu.add.w v4, v1, v1
    nop
    valu.add.w v5, v1, v1
    nop
.endkernel

.check 0x10100 16

.stim 20 irq 3 1
.stim 21 irq 3 0
