; -----------------------------------------------------------------------------
; couple_rti_cancel_estatus.s : ESTATUS after a trap cancels a kernel-ending rti
; -----------------------------------------------------------------------------

; kb_long runs under start_l in loose mode when a misaligned ldw traps, and an
; rti with ESTATUS.MODE tight issues in the cycle of that trap's boundary. The
; rti ends the kernel in its own cycle and the trap cancels the rti, so
; ESTATUS takes the sequencer as the packets before the ldw left it, loose with
; SEQ_BUSY set (0xa). The trap then ends kb_long itself, and the handler
; returns to after, which stores STATUS before and after a wait, the trap
; count, CAUSE, ESTATUS and TVAL. In the model the start_l (0x00b) issues in
; cycle 17, the ldw (0x00e) in 20 and the rti (0x011) in 23, the trap is taken
; at the end of 23, and the handler's rti (0x023) issues in 32.
;! trace expect start_l_starts==1
;! trace expect RETURN==2
;! trace expect kernels_ended==1
;! trace expect precise_entries==1
;! trace expect returns_checked==2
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
    stw r31, [r41+16]
    stw r32, [r41+20]
    halt

trap_handler:
    csrr r30, CAUSE || addi r40, r40, 1
    csrw EPC, r60
    csrr r31, ESTATUS
    csrr r32, TVAL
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

.check 0x10100 24
