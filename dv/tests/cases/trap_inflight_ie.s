; -----------------------------------------------------------------------------
; trap_inflight_ie.s : an SU csrw of STATUS.IE beside a kernel decode trap
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, handler || movi r3, 1
    csrw TVEC, r1 || movi r2, 0x0101
    vmov.w v1, r2 || movi r60, 0
    movi r43, 0x0100
    nop
    nop

; trial 0: IE clear, the SU sets it in the cycle of the trap
    start_l kb_bad
    nop
    nop
    nop
    csrw STATUS, r3
    nop
    wait
    csrr r5, STATUS
    stw r5, [r43+0]
    addi r43, r43, 32

; trial 1: IE set, the SU clears it in the cycle of the trap
    csrw STATUS, r3
    nop
    nop
    nop
    start_l kb_bad
    nop
    nop
    nop
    csrw STATUS, r0
    nop
    wait
    csrr r5, STATUS
    stw r5, [r43+0]
    stw r60, [r0+0x140]
    halt

; record STATUS, ESTATUS, EPC and CAUSE and return
handler:
    csrr r20, STATUS || addi r60, r60, 1
    csrr r21, ESTATUS || stw r20, [r43+4]
    csrr r22, EPC || stw r21, [r43+8]
    csrr r23, CAUSE || stw r22, [r43+12]
    stw r23, [r43+16]
    rti

; packet 2 issues beside the SU's packet 4 after start_l
.org 0x600
.kernel kb_bad
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    vmov.s r20, v1, 0
    valu.add.w v5, v1, v1
.endkernel

.check 0x10100 72
