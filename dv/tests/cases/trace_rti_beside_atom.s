; -----------------------------------------------------------------------------
; trace_rti_beside_atom.s : RETURN in the cycle of a kernel loop-end atom
; -----------------------------------------------------------------------------

; The line 3 handler starts kb_atom and returns in the cycle in which the
; kernel's SLP0 END issues, with ESTATUS.MODE loose and the ESEQ valid bit
; clear. The atom of that cycle is written ahead of the RETURN, which counts
; the END, and the kernel keeps running.
;! trace expect kernels_kept=1
;! trace expect returns_beside_kernel_atom=1
    movi r1, 0x0400 || movi r2, 0x0008
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r6, 40
    movi r50, 0x3 || movi r51, 0
    ibpf kb_atom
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

; start_l in s, the END in s + 5 beside the rti
.org 0x40c
    csrw ESTATUS, r50 || addi r40, r40, 1
    csrw ESEQ, r51
    nop
    start_l kb_atom
    nop
    nop
    nop
    nop
    rti

.org 0x600
.kernel kb_atom
    loop lp0, 3, kbody, kend
kbody:
    nop
    nop
kend:
    nop
    valu.add.w v3, v1, v1
.endkernel

.check 0x10100 16

.stim 20 irq 3 1
.stim 21 irq 3 0
