; -----------------------------------------------------------------------------
; couple_rti_resume_decode.s : rti discards an ILLEGAL packet after a hold
; -----------------------------------------------------------------------------

; Line 0 suspends kb_bad while its third packet holds on an empty pop. The
; handler resumes it in loose mode and returns to cont, which writes ESTATUS
; tight and EPC and pushes a word that commits in the cycle before its own
; rti. The resumed packet issues then (cycle 51 in the model's log), and the
; next one, a reserved V0 opcode beside a store, is due in the rti's cycle
; 52. The rti discards it without a trap, so the store never lands.
;! trace expect interrupt_entries=1
;! trace expect kernel_resumes=1
;! trace expect kernels_ended=1
;! trace expect returns_checked=2
    movi r1, 0x0400 || movi r2, 0x0001
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, 0x0400
    csrw VA_ADDR0, r4 || movi r5, 0x0123
    vmov.w v1, r3 || movi r50, 0x2
    vmov.w v2, r5 || movi r60, cont
    vmov.w v4, r5 || movi r61, after
    movi r41, 0x0100 || movi r6, 0x0040
    movi r7, 0x0500
    csrw VA_ADDR1, r7
    ibpf kb_bad
    csrw STATUS, r3
    start_l kb_bad
spin:
    br spin

; loose mode with IE clear, kb_bad held on its pop
cont:
    csrw ESTATUS, r0 || bpush r6
    csrw EPC, r61
    nop
    nop
    nop
    rti

after:
    csrr r8, STATUS
    csrr r9, BCQ_COUNT
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v4
    stw r8, [r41+0]
    stw r9, [r41+4]
    stw r10, [r41+8]
    stw r11, [r41+12]
    halt

.org 0x400
    csrr r10, ESEQ
    csrr r11, CAUSE
    csrw ESTATUS, r50
    csrw EPC, r60
    nop
    nop
    nop
    nop
    rti

.org 0x600
.kernel kb_bad
    valu.add.w v3, v1, v1
    nop
    valu.add.w v2, v1, bcq
    raw.v0 0x94000000 || vst.w [va1+0], v1
    valu.add.w v4, v1, v1
.endkernel

.check 0x10100 16
.check 0x40400 128
.check 0x40500 64

.stim 30 irq 0 1
.stim 31 irq 0 0
