; -----------------------------------------------------------------------------
; couple_rti_due_trigger_issue.s : first trigger packet beside a tight rti
; -----------------------------------------------------------------------------

; Entry 0, armed over the APB, claims kb_due in cycle D in loose mode with the
; sequencer idle. A top-level rti with ESTATUS.MODE tight issues in D + 2, the
; due cycle of the first packet, which can issue. That packet issues beside
; the rti and completes, so its vst alone reaches the VMEM, and the rti ends
; kb_due before its second packet. TRIG_LATE and IRQ_PENDING are stored for
; the comparison with the model. The model's trace log places the claim
; (K 1 100 3c) at cycle 109 and its commit log the rti (I 0 013) and the first
; packet (I 1 100) at 111, and the simulator's commit log matches it.
;! trace expect trigger_starts=1
;! trace expect kernels_ended=1
;! trace expect returns_checked=1

; i_sys_time counts from 0 in cycle E, so entry 0 claims in cycle 109 and
; the rti must issue in 111
.equ TRIGGER_TIME 107

.apb 0x004 0
.apb 0x840 TRIGGER_TIME
.apb 0x844 0
.apb 0x848 (kb_due<<7)|60
.apb 0x824 1

    movi r3, 1 || movi r50, 0x0
    movi r5, 0x5a17 || movi r60, after
    vmov.w v2, r5 || movi r4, trap_handler
    csrw TVEC, r4 || movi r41, 0x0100
    csrw VA_ADDR0, r0 || movi r30, 0
    movi r31, 0 || movi r40, 0
    movi r6, 90
    csrw ESTATUS, r50
    csrw EPC, r60
    csrw ESEQ, r0
    vrel

; the prefetch of entry 0 makes kb_due resident long before it falls due
    loop lp0, r6, settle, settle
    nop
    nop
settle:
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
    csrr r9, TRIG_LATE
    csrr r10, IRQ_PENDING
    csrr r11, VA_ADDR0
    stw r8, [r41+0]
    stw r9, [r41+4]
    stw r10, [r41+8]
    stw r11, [r41+12]
    stw r40, [r41+16]
    stw r30, [r41+20]
    stw r31, [r41+24]
    halt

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
    vst.4.w [va0+0], v2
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
.check 0x10100 32
.check 0x40000 0x400
