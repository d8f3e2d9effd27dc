; -----------------------------------------------------------------------------
; irq_inflight_epc.s : EPC, ESTATUS and ESEQ written as line 0 rises
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 1
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r7, wrong
    movi r43, 0x00f0
    movi r8, 0x0055 || movi r40, 0
    movhi r8, 0x0123

; trial 0: ESEQ written in cycle 14 as line 0 rises
    csrw IRQ_PENDING, r2 || addi r43, r43, 16
    csrw STATUS, r3
    nop
    nop
    nop
    csrw ESEQ, r8
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    csrr r5, STATUS
    stw r5, [r43+0]

; trial 1: ESTATUS written in cycle 42 as line 0 rises
    csrw IRQ_PENDING, r2 || addi r43, r43, 16
    csrw STATUS, r3
    nop
    nop
    nop
    csrw ESTATUS, r0
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    csrr r5, STATUS
    stw r5, [r43+0]

; trial 2: EPC written in cycle 70 as line 0 rises
    csrw IRQ_PENDING, r2 || addi r43, r43, 16
    csrw STATUS, r3
    nop
    nop
    nop
    csrw EPC, r7
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    csrr r5, STATUS
    stw r5, [r43+0]

    stw r40, [r0+0x130]
    halt

; an EPC that the entry should have replaced
.org 0x300
wrong:
    movi r9, 0x0bad
    stw r9, [r0+0x134]
    halt

; line 0 records EPC, ESTATUS and ESEQ
.org 0x400
    csrr r20, EPC || addi r40, r40, 1
    csrr r21, ESTATUS || stw r20, [r43+4]
    csrr r22, ESEQ || stw r21, [r43+8]
    stw r22, [r43+12]
    rti

.check 0x10100 56

.stim 14 irq 0 1
.stim 15 irq 0 0
.stim 42 irq 0 1
.stim 43 irq 0 0
.stim 70 irq 0 1
.stim 71 irq 0 0
