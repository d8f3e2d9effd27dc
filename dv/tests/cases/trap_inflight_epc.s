; -----------------------------------------------------------------------------
; trap_inflight_epc.s : EPC, ESTATUS and ESEQ written beside a kernel decode trap
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, handler || movi r3, 1
    csrw TVEC, r1 || movi r2, 0x0101
    vmov.w v1, r2 || movi r60, 0
    movi r43, 0x00f0
    movi r7, wrong || movi r8, 0x4e03
    movhi r8, 0x3000

; trial 0: ESEQ written in the cycle of the trap names packet 3 of kb_bad,
; which the trap handler's rti resumes
    csrw STATUS, r3 || addi r43, r43, 16
    nop
    nop
    nop
    start_l kb_bad
    nop
    nop
    nop
    csrw ESEQ, r8
    nop
    wait
    csrr r5, STATUS
    stw r5, [r43+0] || csrw ESEQ, r0

; trial 1: ESTATUS written in the cycle of the trap
    csrw STATUS, r3 || addi r43, r43, 16
    nop
    nop
    nop
    start_l kb_bad
    nop
    nop
    nop
    csrw ESTATUS, r0
    nop
    wait
    csrr r5, STATUS
    stw r5, [r43+0]

; trial 2: EPC written in the cycle of the trap
    csrw STATUS, r3 || addi r43, r43, 16
    nop
    nop
    nop
    start_l kb_bad
    nop
    nop
    nop
    csrw EPC, r7
    nop
    wait
    csrr r5, STATUS
    stw r5, [r43+0]

    stw r60, [r0+0x130]
    halt

; an EPC that the entry should have replaced
.org 0x300
wrong:
    movi r9, 0x0bad
    stw r9, [r0+0x134]
    halt

; record EPC, ESTATUS and ESEQ and return
handler:
    csrr r20, EPC || addi r60, r60, 1
    csrr r21, ESTATUS || stw r20, [r43+4]
    csrr r22, ESEQ || stw r21, [r43+8]
    stw r22, [r43+12]
    rti

; packet 2 issues beside the SU's packet 4 after start_l
.org 0x600
.kernel kb_bad
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    vmov.s r20, v1, 0
    valu.add.w v5, v1, v1
.endkernel

.check 0x10100 56
