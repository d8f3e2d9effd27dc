; -----------------------------------------------------------------------------
; trig_rti_held_nopop_d0.s : tight rti in the claim cycle of a free start
; -----------------------------------------------------------------------------

; Entry 0, armed over the APB, claims kb_free in cycle D while the top-level
; program runs in loose mode with the sequencer idle. The kernel's first
; packet pops nothing and is due in D + 2. The rti, with ESTATUS.MODE tight,
; issues in D, so the start is cancelled and late (TRIG_LATE bit 0,
; IRQ_PENDING bit 31), and no packet of kb_free issues. The model's trace log
; has the claim in cycle 18 and its commit log the rti (0x00f) in cycle 18.
;! trace expect trigger_starts==1
;! trace expect KDROP==0
;! trace expect kernels_ended==1
;! trace expect returns_checked==1
;! trace expect returns_beside_kernel==0
.apb 0x840 16
.apb 0x844 0
.apb 0x848 (kb_free<<7)|4
.apb 0x824 1

    movi r3, 1 || movi r7, 0x77
    ibpf kb_free
    movi r50, 0 || movi r60, after
    vmov.w v1, r3
    vmov.w v2, r7
    vmov.w v3, r7
    vmov.w v4, r7
    csrw ESTATUS, r50
    csrw EPC, r60
    csrw ESEQ, r0
    vrel
    nop
    nop
    nop
    nop
    rti
    nop

after:
    csrr r8, STATUS
    wait
    csrr r9, TRIG_LATE
    csrr r10, IRQ_PENDING
    csrr r11, STATUS
    stw r8, [r0+0x100]
    stw r9, [r0+0x104]
    stw r10, [r0+0x108]
    stw r11, [r0+0x10c]
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v4
    halt

.org 0x100
.kernel kb_free
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    nop
.endkernel

.check 0x10100 16
.check 0x40000 192
