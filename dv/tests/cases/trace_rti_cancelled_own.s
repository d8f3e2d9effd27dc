; -----------------------------------------------------------------------------
; trace_rti_cancelled_own.s : rti whose own packet traps beside a kernel
; -----------------------------------------------------------------------------

; A tight-mode rti issues with a misaligned load in its own packet while
; kb_long runs. The rti ends the kernel in its cycle, and the trap cancels
; the rti, so the ENTRY undoes the RETURN, and the trap ends the kernel
; itself. The handler returns to after.
;! trace expect precise_entries=1
;! trace expect returns_checked=2
.apb 0x004 0

    movi r4, trap_handler || movi r42, 0x0102
    csrw TVEC, r4 || movi r3, 1
    movi r50, 0x1 || movi r60, after
    vmov.w v1, r3 || movi r41, 0x0100
    ibpf kb_long
    csrw ESTATUS, r50 || movi r40, 0
    csrw EPC, r60
    csrw ESEQ, r0
    nop
    nop
    nop
    start_l kb_long
    nop
    nop
    nop
    nop
    rti || ldw r52, [r42+0]
    nop

after:
    csrr r8, STATUS
    wait
    csrr r9, STATUS
    stw r8, [r41+0]
    stw r9, [r41+4]
    stw r40, [r41+8]
    stw r30, [r41+12]
    halt

trap_handler:
    csrr r30, CAUSE || addi r40, r40, 1
    csrw EPC, r60
    nop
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

.check 0x10100 16
