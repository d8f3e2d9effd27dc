; -----------------------------------------------------------------------------
; couple_rti_startl_s1_decode.s : tight rti the cycle after start_l, bad packet
; -----------------------------------------------------------------------------

; Line 0 is taken in tight mode with no kernel. Its handler issues start_l
; kb_due and then rti at once, so the rti comes in s + 1, the cycle before the
; first packet of kb_due is due. That packet holds a reserved V0 opcode beside
; a vst. ESTATUS.MODE is tight, so the rti ends kb_due, the packet raises no
; trap, no packet of kb_due issues and no vst of it reaches the VMEM. The
; model's commit log places the start_l (I 0 400) at cycle 126 and the rti
; (I 0 401) at 127.
;! trace expect start_l_starts=1
;! trace expect kernels_ended=1
;! trace expect returns_checked=1
.apb 0x004 0

    movi r1, 0x0400 || movi r2, 0x0001
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, trap_handler
    csrw TVEC, r4 || movi r41, 0x0100
    movi r5, 0x5a17 || movi r40, 0
    vmov.w v2, r5 || movi r6, 200
    csrw VA_ADDR0, r0 || movi r7, 0
    movi r30, 0 || movi r31, 0
    ibpf kb_due
    csrw STATUS, r3
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    addi r7, r7, 1
    csrr r8, STATUS
    wait
    csrr r9, VA_ADDR0
    stw r7, [r41+0]
    stw r8, [r41+4]
    stw r40, [r41+8]
    stw r9, [r41+12]
    stw r30, [r41+16]
    stw r31, [r41+20]
    halt

; line 0
.org 0x400
    start_l kb_due || addi r40, r40, 1
    rti
    nop

; counts any trap, which would be a fault here
trap_handler:
    csrr r30, CAUSE || addi r40, r40, 16
    csrr r31, EPC
    nop
    nop
    nop
    rti

; I-Buff entries 0 to 7
.org 0x100
.kernel kb_due
    raw.v0 0x94000000 || vst.4.w [va0+0], v2
    vst.4.w [va0+4], v2
    vst.4.w [va0+8], v2
    vst.4.w [va0+12], v2
    vst.4.w [va0+16], v2
    vst.4.w [va0+20], v2
    vst.4.w [va0+24], v2
    vst.4.w [va0+28], v2
.endkernel

; VMEM 0x000 to 0x0ef in the AXI view of 16 and of 4 lanes
.check 0x10100 24
.check 0x40000 0x400

.stim 120 irq 0 1
.stim 121 irq 0 0
