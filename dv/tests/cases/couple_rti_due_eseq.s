; -----------------------------------------------------------------------------
; couple_rti_due_eseq.s : resuming rti in the due cycle of a handler kernel
; -----------------------------------------------------------------------------

; Line 0 is taken in loose mode with the sequencer idle. Its handler writes
; ESEQ naming kb_other at its packet 3 with the valid bit set, issues 4 empty
; packets, start_l kb_due, an empty packet and rti, which lands in the due
; cycle of the first packet of kb_due. That packet holds a reserved V0 opcode
; beside a vst. The rti ends kb_due with the packet discarded and no trap, and
; kb_other runs from packet 3 to its end beside the interrupted program. Its
; stores land at VMEM 0x10c to 0x11f, and none of kb_due reaches the VMEM.
; The model's commit log places the start_l (I 0 405) at cycle 131 and the
; rti (I 0 407) at 133, and the simulator's log matches it.
;! trace expect start_l_starts=1
;! trace expect kernels_ended=1
;! trace expect kernel_resumes=1
;! trace expect returns_checked=1
.apb 0x004 0

    movi r1, 0x0400 || movi r2, 0x0001
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, trap_handler
    csrw TVEC, r4 || movi r41, 0x0100
    movi r5, 0x5a17 || movi r40, 0
    vmov.w v2, r5 || movi r5, 0x3c4b
    vmov.w v3, r5 || movi r6, 200
    csrw VA_ADDR0, r0 || movi r7, 0
    csrw VA_ADDR1, r41 || movi r30, 0
    movi r31, 0 || movi r51, ESEQ_OTHER & 0xffff
    movhi r51, ESEQ_OTHER >> 16
    ibpf kb_due
    ibpf kb_other
    csrw STATUS, r3
    vrel
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    addi r7, r7, 1
    csrr r8, STATUS
    wait
    csrr r9, VA_ADDR0
    csrr r10, VA_ADDR1
    stw r7, [r41+0]
    stw r8, [r41+4]
    stw r40, [r41+8]
    stw r9, [r41+12]
    stw r10, [r41+16]
    stw r30, [r41+20]
    stw r31, [r41+24]
    halt

; line 0
.org 0x400
    csrw ESEQ, r51 || addi r40, r40, 1
    nop
    nop
    nop
    nop
    start_l kb_due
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

; I-Buff entries 0 to 59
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
    vst.4.w [va0+32], v2
    vst.4.w [va0+36], v2
    vst.4.w [va0+40], v2
    vst.4.w [va0+44], v2
    vst.4.w [va0+48], v2
    vst.4.w [va0+52], v2
    vst.4.w [va0+56], v2
    vst.4.w [va0+60], v2
    vst.4.w [va0+64], v2
    vst.4.w [va0+68], v2
    vst.4.w [va0+72], v2
    vst.4.w [va0+76], v2
    vst.4.w [va0+80], v2
    vst.4.w [va0+84], v2
    vst.4.w [va0+88], v2
    vst.4.w [va0+92], v2
    vst.4.w [va0+96], v2
    vst.4.w [va0+100], v2
    vst.4.w [va0+104], v2
    vst.4.w [va0+108], v2
    vst.4.w [va0+112], v2
    vst.4.w [va0+116], v2
    vst.4.w [va0+120], v2
    vst.4.w [va0+124], v2
    vst.4.w [va0+128], v2
    vst.4.w [va0+132], v2
    vst.4.w [va0+136], v2
    vst.4.w [va0+140], v2
    vst.4.w [va0+144], v2
    vst.4.w [va0+148], v2
    vst.4.w [va0+152], v2
    vst.4.w [va0+156], v2
    vst.4.w [va0+160], v2
    vst.4.w [va0+164], v2
    vst.4.w [va0+168], v2
    vst.4.w [va0+172], v2
    vst.4.w [va0+176], v2
    vst.4.w [va0+180], v2
    vst.4.w [va0+184], v2
    vst.4.w [va0+188], v2
    vst.4.w [va0+192], v2
    vst.4.w [va0+196], v2
    vst.4.w [va0+200], v2
    vst.4.w [va0+204], v2
    vst.4.w [va0+208], v2
    vst.4.w [va0+212], v2
    vst.4.w [va0+216], v2
    vst.4.w [va0+220], v2
    vst.4.w [va0+224], v2
    vst.4.w [va0+228], v2
    vst.4.w [va0+232], v2
    vst.4.w [va0+236], v2
.endkernel

; I-Buff entries 64 to 71
.org 0x240
.kernel kb_other
    vst.4.w [va1+0], v3
    vst.4.w [va1+4], v3
    vst.4.w [va1+8], v3
    vst.4.w [va1+12], v3
    vst.4.w [va1+16], v3
    vst.4.w [va1+20], v3
    vst.4.w [va1+24], v3
    vst.4.w [va1+28], v3
.endkernel

; kb_other at packet 3, valid
.equ ESEQ_OTHER (kb_other<<19)|(8<<12)|(1<<11)|(kb_other+3)

; VMEM 0x000 to 0x11f in the AXI view of 16 and of 4 lanes
.check 0x10100 32
.check 0x40000 0x480

.stim 120 irq 0 1
.stim 121 irq 0 0
