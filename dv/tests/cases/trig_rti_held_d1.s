; -----------------------------------------------------------------------------
; trig_rti_held_d1.s : tight rti one cycle after a held trigger claim
; -----------------------------------------------------------------------------

; Entry 0, armed over the APB, claims kb_held in cycle D while the top-level
; program runs in loose mode with the sequencer idle. The kernel's first
; packet pops the empty queue. The rti, with ESTATUS.MODE tight, issues in
; D + 1, so the start is cancelled and late (TRIG_LATE bit 0, IRQ_PENDING
; bit 31), and no packet of kb_held issues. The model's trace log has the
; claim in cycle 17 and its commit log the rti (0x00f) in cycle 18.
;! trace expect trigger_starts==1
;! trace expect KDROP==0
;! trace expect kernels_ended==1
;! trace expect returns_checked==1
.apb 0x840 15
.apb 0x844 0
.apb 0x848 (kb_held<<7)|4
.apb 0x824 1

    movi r3, 1 || movi r7, 0x77
    ibpf kb_held
    movi r50, 0 || movi r60, after
    vmov.w v1, r3
    vmov.w v2, r7
    vmov.w v3, r7
    csrw ESTATUS, r50
    csrw EPC, r60
    csrw ESEQ, r0
    vrel
    nop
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

; the discarded pop must leave this word in the queue
    bpush r3
    nop
    nop
    nop
    nop
    csrr r11, BCQ_COUNT
    stw r8, [r0+0x100]
    stw r9, [r0+0x104]
    stw r10, [r0+0x108]
    stw r11, [r0+0x10c]
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    halt

.org 0x100
.kernel kb_held
    valu.add.w v2, v1, bcq
    valu.add.w v3, v1, v1
    nop
    nop
.endkernel

.check 0x10100 16
.check 0x40000 128
