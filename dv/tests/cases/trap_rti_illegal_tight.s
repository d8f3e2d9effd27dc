; -----------------------------------------------------------------------------
; trap_rti_illegal_tight.s : ILLEGAL packet of a kernel ended by a tight rti
; -----------------------------------------------------------------------------

; Line 3 is taken in tight mode with no kernel. Its handler starts kb_bad,
; whose packet 0x143 holds a scalar slot and is in SDI when the handler's
; rti to tight mode issues and ends kb_bad. The packet is discarded with the
; kernel and raises no decode trap, so the trap handler never runs and the
; program resumes in tight mode.
.apb 0x004 0

    movi r1, 0x0400 || movi r2, 0x0008
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, trap_handler
    csrw TVEC, r4 || movi r41, 0x0100
    vmov.w v1, r3 || movi r40, 0
    movi r6, 40 || movi r7, 0
    movi r30, 0 || movi r31, 0
    movi r32, 0 || movi r33, 0
    ibpf kb_bad
    csrw STATUS, r3
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    addi r7, r7, 1
    csrr r8, STATUS
    wait
    vmov.w v6, r7
    stw r7, [r41+0]
    stw r8, [r41+4]
    stw r40, [r41+8]
    stw r10, [r41+12]
    stw r30, [r41+16]
    stw r31, [r41+20]
    stw r32, [r41+24]
    stw r33, [r41+28]
    halt

; line 3
.org 0x40c
    csrr r10, ESTATUS || addi r40, r40, 1
    start_l kb_bad
    nop
    nop
    nop
    nop
    rti
    nop

trap_handler:
    csrr r30, CAUSE || addi r40, r40, 16
    csrr r31, EPC
    csrr r32, ESTATUS
    csrr r33, STATUS
    nop
    rti

.org 0x140
.kernel kb_bad
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1 || addi r20, r3, 1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
.endkernel

.stim 40 irq 3 1
.stim 41 irq 3 0

.check 0x10100 32
