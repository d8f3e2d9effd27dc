; -----------------------------------------------------------------------------
; trace_rti_beside_kstart.s : RETURN in the cycle of a trigger KSTART
; -----------------------------------------------------------------------------

; Entry 0 claims kb_trig in the cycle in which a top-level rti issues, with
; ESTATUS.MODE loose and the ESEQ valid bit clear. The KSTART of group 2 and
; the RETURN of group 5 share the cycle, and the claimed kernel keeps its
; start, so RETURN gives kernel position 0 and the kernel runs after it.
;! trace expect trigger_starts=1
;! trace expect kernels_kept=1
;! trace expect returns_checked=1
.apb 0x840 19
.apb 0x844 0
.apb 0x848 (kb_trig<<7)|4
.apb 0x824 1

    movi r3, 1 || movi r50, 0x2
    vmov.w v1, r3 || movi r60, after
    ibpf kb_trig
    csrw ESTATUS, r50
    csrw EPC, r60
    csrw ESEQ, r0
    vrel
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
    rti
    nop

after:
    wait
    csrr r8, STATUS
    csrr r9, TRIG_LATE
    stw r8, [r0+0x100]
    stw r9, [r0+0x104]
    halt

.org 0x100
.kernel kb_trig
    valu.add.w v2, v1, v1
    nop
    valu.add.w v3, v1, v1
    nop
.endkernel

.check 0x10100 8
