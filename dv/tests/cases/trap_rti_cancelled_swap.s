; -----------------------------------------------------------------------------
; trap_rti_cancelled_swap.s : cancelled rti that would end one kernel and resume another
; -----------------------------------------------------------------------------

; Line 3 is taken in tight mode with no kernel. Its handler writes ESTATUS
; loose and ESEQ naming kb_resume, starts kb_long and issues rti beside a
; misaligned load while kb_long runs. The trap cancels the rti, so kb_long is
; running again and the trap ends it, and kb_resume was never suspended. The
; trap handler stores STATUS, whose SEQ_BUSY and SUSPENDED must both be clear.
;! trace expect precise_entries=1
;! trace expect interrupt_entries=1
.apb 0x004 0

    movi r1, 0x0400 || movi r2, 0x0008
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, trap_handler
    csrw TVEC, r4 || movi r41, 0x0100
    vmov.w v1, r3 || movi r40, 0
    movi r6, 40 || movi r7, 0
    movi r50, 0x2 || movi r51, 0x4e41
    movhi r51, 0x3200
    movi r42, 0x0102 || movi r60, after
    ibpf kb_long
    ibpf kb_resume
    csrw STATUS, r3
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    addi r7, r7, 1
    wait
    stw r7, [r41+0]
    stw r40, [r41+4]
    halt

; line 3
.org 0x40c
    csrw ESTATUS, r50 || addi r40, r40, 1
    csrw ESEQ, r51
    csrw EPC, r60
    start_l kb_long
    nop
    nop
    nop
    nop
    nop
    rti || ldw r52, [r42+0]
    nop

after:
    wait
    csrr r8, STATUS
    stw r30, [r41+8]
    stw r31, [r41+12]
    stw r32, [r41+16]
    stw r8, [r41+20]
    halt

trap_handler:
    csrr r30, STATUS || addi r40, r40, 16
    csrr r31, ESTATUS
    csrr r32, CAUSE
    csrw EPC, r60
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

.stim 40 irq 3 1
.stim 41 irq 3 0

.check 0x10100 24
