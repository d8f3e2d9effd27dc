; -----------------------------------------------------------------------------
; couple_rti_due_refetch.s : rti in the due cycle of a copied resume packet
; -----------------------------------------------------------------------------

; Line 0 is taken in tight mode with no kernel. Its handler returns to
; resumed with ESTATUS.MODE loose and ESEQ naming kb_other at packet 3, which
; is not resident, so the sequencer copies kb_other before its resume packet.
; The program there writes ESTATUS tight and EPC and issues a top-level rti in
; the cycle in which the resume packet is due, 2 cycles after kb_other becomes
; resident. That packet holds a reserved V0 opcode beside a vst. The
; rti ends kb_other with the packet discarded and no trap, and no vst of
; kb_other reaches the VMEM. The model's commit log places the handler's rti
; (I 0 407) at cycle 133 and the second rti (I 0 01c) at 147. With one more
; empty packet ahead of the second rti the model takes ILLEGAL for the resume
; packet issued in 147, so 147 is its due cycle, and the simulator's log
; matches the model's.
;! trace expect kernel_resumes=1
;! trace expect kernels_ended=1
;! trace expect returns_checked=2
.apb 0x004 0

    movi r1, 0x0400 || movi r2, 0x0001
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, trap_handler
    csrw TVEC, r4 || movi r41, 0x0100
    movi r5, 0x3c4b || movi r40, 0
    vmov.w v3, r5 || movi r6, 200
    csrw VA_ADDR1, r41 || movi r7, 0
    movi r30, 0 || movi r31, 0
    movi r50, 0x2 || movi r52, resumed
    movi r51, ESEQ_OTHER & 0xffff
    movhi r51, ESEQ_OTHER >> 16
    movi r53, 0 || movi r54, after
    csrw STATUS, r3
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    addi r7, r7, 1

; the copy of kb_other runs beside these packets
resumed:
    csrw ESTATUS, r53
    csrw EPC, r54
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    rti
    nop

after:
    wait
    csrr r8, STATUS
    csrr r9, VA_ADDR1
    stw r7, [r41+0]
    stw r8, [r41+4]
    stw r40, [r41+8]
    stw r9, [r41+12]
    stw r30, [r41+16]
    stw r31, [r41+20]
    halt

; line 0
.org 0x400
    csrw ESTATUS, r50 || addi r40, r40, 1
    csrw ESEQ, r51
    csrw EPC, r52
    nop
    nop
    nop
    nop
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

; I-Buff entries 64 to 71
.org 0x240
.kernel kb_other
    vst.4.w [va1+0], v3
    vst.4.w [va1+4], v3
    vst.4.w [va1+8], v3
    raw.v0 0x94000000 || vst.4.w [va1+12], v3
    vst.4.w [va1+16], v3
    vst.4.w [va1+20], v3
    vst.4.w [va1+24], v3
    vst.4.w [va1+28], v3
.endkernel

; kb_other at packet 3, valid
.equ ESEQ_OTHER (kb_other<<19)|(8<<12)|(1<<11)|(kb_other+3)

; VMEM 0x100 to 0x11f in the AXI view of 16 and of 4 lanes
.check 0x10100 24
.check 0x40000 0x480

.stim 120 irq 0 1
.stim 121 irq 0 0
