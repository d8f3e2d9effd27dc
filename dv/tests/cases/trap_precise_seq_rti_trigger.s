; -----------------------------------------------------------------------------
; trap_precise_seq_rti_trigger.s : trap cancels an rti that ended a trigger start
; -----------------------------------------------------------------------------

; Entry 0 claims kb_trig in cycle 22, and a top-level rti with ESTATUS.MODE
; tight issues in cycle 23, so it ends the kernel before its first packet and
; the start is late. A misaligned ldw beside the rti traps at the end of cycle
; 26 and cancels the rti. No packet of kb_trig issued by that boundary, so
; ESTATUS.SEQ_BUSY is clear. The trap handler stores ESTATUS, STATUS, CAUSE and
; TRIG_LATE for the comparison with the model.
.apb 0x004 0
.apb 0x840 20
.apb 0x844 0
.apb 0x848 (kb_trig<<7)|4
.apb 0x824 1

    movi r3, 1 || movi r50, 0x0
    vmov.w v1, r3 || movi r60, after
    ibpf kb_trig || movi r4, trap_handler
    csrw TVEC, r4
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
    rti || ldw r45, [r0+2]
    nop

after:
    halt

trap_handler:
    csrr r30, ESTATUS
    csrr r31, STATUS || stw r30, [r0+0x100]
    csrr r32, CAUSE || stw r31, [r0+0x104]
    csrr r33, TRIG_LATE || stw r32, [r0+0x108]
    stw r33, [r0+0x10c]
    halt

.org 0x100
.kernel kb_trig
    valu.add.w v2, v1, v1
    nop
    valu.add.w v3, v1, v1
    nop
.endkernel

.check 0x10100 16
