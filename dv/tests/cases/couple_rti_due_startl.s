; -----------------------------------------------------------------------------
; couple_rti_due_startl.s : tight rti in the due cycle of a handler kernel
; -----------------------------------------------------------------------------

; Line 0 is taken in tight mode with no kernel. Its handler issues start_l
; kb_due, an empty packet and rti, so the rti lands in the cycle in which the
; first packet of kb_due is due (start_l + 2). That packet holds a reserved V0
; opcode beside a vst. ESTATUS.MODE is tight, so the rti ends kb_due, the
; packet is discarded without a trap, no vst of kb_due reaches the VMEM and
; the program runs on to its halt. The model's commit log places the start_l
; (I 0 400) at cycle 126 and the rti (I 0 402) at 128, and the simulator's log
; matches it.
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

; VMEM 0x000 to 0x0ef in the AXI view of 16 and of 4 lanes
.check 0x10100 24
.check 0x40000 0x400

.stim 120 irq 0 1
.stim 121 irq 0 0
