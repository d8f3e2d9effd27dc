; -----------------------------------------------------------------------------
; trace_rti_cancelled.s : rti cancelled by a precise trap beside a kernel
; -----------------------------------------------------------------------------

; A misaligned load traps while kb_long runs, and a tight-mode rti issues in
; the last cycle before the boundary. The ENTRY of the next cycle counts from
; the RETURN, and its drop counts reach back past it, so the RETURN and its
; end of the kernel are undone. The trap ends the kernel itself, and the
; handler returns to after.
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
    ldw r52, [r42+0]
    nop
    nop
    rti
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
