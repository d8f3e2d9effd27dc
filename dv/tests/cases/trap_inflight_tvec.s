; -----------------------------------------------------------------------------
; trap_inflight_tvec.s : an SU csrw of TVEC beside a kernel decode trap
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, handler_a || movi r2, 0x0101
    movi r4, handler_b || movi r60, 0
    vmov.w v1, r2 || movi r43, 0x0100
    nop
    nop

; trial 0: TVEC moves in the cycle of the trap
    csrw TVEC, r1
    nop
    nop
    nop
    start_l kb_bad
    nop
    nop
    nop
    csrw TVEC, r4
    nop
    wait
    addi r43, r43, 16

; trial 1: TVEC moves in the first cycle after the trap
    csrw TVEC, r1
    nop
    nop
    nop
    start_l kb_bad
    nop
    nop
    nop
    nop
    csrw TVEC, r4
    wait
    stw r60, [r0+0x120]
    halt

; each handler records its name, EPC and CAUSE and returns
handler_a:
    csrr r22, EPC || movi r21, 0x00aa
    csrr r23, CAUSE || stw r21, [r43+0]
    stw r22, [r43+4] || addi r60, r60, 1
    stw r23, [r43+8]
    rti

handler_b:
    csrr r22, EPC || movi r21, 0x00bb
    csrr r23, CAUSE || stw r21, [r43+0]
    stw r22, [r43+4] || addi r60, r60, 1
    stw r23, [r43+8]
    rti

; packet 2 issues beside the SU's packet 4 after start_l
.org 0x600
.kernel kb_bad
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    vmov.s r20, v1, 0
    valu.add.w v5, v1, v1
.endkernel

.check 0x10100 40
