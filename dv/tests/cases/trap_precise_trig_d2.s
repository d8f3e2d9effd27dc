; -----------------------------------------------------------------------------
; trap_precise_trig_d2.s : trap boundary beside the first trigger packet
; -----------------------------------------------------------------------------

; Entry 0, armed over the APB, claims the resident kb_trig in cycle D while
; the top-level program runs in loose mode with the sequencer idle. The
; misaligned ldw issues in D - 1, so its trap boundary falls at the end of
; D + 2, the cycle in which the first kernel packet issues. The start is not
; late, ESTATUS reads 0xa (loose, SEQ_BUSY set), and the trap cancels that
; packet. The trace holds KSTART and then the ENTRY, with no KDROP. The
; model's trace log has the claim in cycle 17 and its commit log the ldw
; (0x00d) in cycle 16, the kernel packet and the trap event in cycle 19.
;! trace expect trigger_starts==1
;! trace expect KDROP==0
;! trace expect trap_entries==1
;! trace expect precise_entries==1
.apb 0x004 0
.apb 0x840 15
.apb 0x844 0
.apb 0x848 (kb_trig<<7)|6
.apb 0x824 1

    movi r4, trap_handler || movi r42, 0x3000
    ibpf kb_trig
    csrw TVEC, r4 || movi r5, 0x55
    movi r6, 0x66
    vrel
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    ldw r50, [r42+2]
    nop
    nop
    nop
    nop
    nop
    halt

.org 0x100
.kernel kb_trig
    vmov.w v2, r5
    vmov.w v3, r6
    vmov.w v4, r5
    vmov.w v5, r6
    vmov.w v6, r5
    vmov.w v7, r6
.endkernel

.org 0x400
trap_handler:
    csrr r30, ESTATUS
    csrr r31, STATUS
    csrr r32, CAUSE
    csrr r33, TRIG_LATE
    csrr r34, IRQ_PENDING
    csrr r35, EPC
    stw r30, [r0+0x100]
    stw r31, [r0+0x104]
    stw r32, [r0+0x108]
    stw r33, [r0+0x10c]
    stw r34, [r0+0x110]
    stw r35, [r0+0x114]
    halt

.check 0x10100 24
