; -----------------------------------------------------------------------------
; trace_rti_ends_trigger_before.s : tight rti one cycle after a trigger claim
; -----------------------------------------------------------------------------

; Entry 0 claims kb_trig one cycle before a top-level rti issues with
; ESTATUS.MODE tight. The rti ends the claimed kernel before its first
; packet, which is due in the cycle after the rti, so no packet of kb_trig
; issues and no KDROP follows the RETURN. TRIG_LATE is stored for the
; comparison with the model.
;! trace expect trigger_starts=1
;! trace expect kernels_ended=1
;! trace expect returns_checked=1
.apb 0x840 19
.apb 0x844 0
.apb 0x848 (kb_trig<<7)|4
.apb 0x824 1

    movi r3, 1 || movi r50, 0x0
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
