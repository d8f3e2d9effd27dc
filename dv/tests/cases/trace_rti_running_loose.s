; -----------------------------------------------------------------------------
; trace_rti_running_loose.s : loose rti keeps the handler's kernel running
; -----------------------------------------------------------------------------

; The line 3 handler starts kb_long and returns while it runs, with
; ESTATUS.MODE loose and the ESEQ valid bit clear. The kernel keeps running
; beside the interrupted loop, so its later packets count from the RETURN.
;! trace expect kernels_kept=1
;! trace expect returns_checked=1
    movi r1, 0x0400 || movi r2, 0x0008
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r6, 40
    movi r50, 0x3 || movi r51, 0
    ibpf kb_long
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
    csrw ESTATUS, r50 || addi r40, r40, 1
    csrw ESEQ, r51
    nop
    start_l kb_long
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

.check 0x10100 16

.stim 20 irq 3 1
.stim 21 irq 3 0
