; -----------------------------------------------------------------------------
; trig_edge_rti_d1_trap_d1.s : trap at D + 1 cancels that cycle's rti
; -----------------------------------------------------------------------------

; Entry 0 claims kb_free in cycle D while the top-level program runs in loose
; mode with the sequencer idle. An rti with ESTATUS.MODE tight issues in D + 1
; and ends the claimed kernel, so the start is cancelled. A misaligned ldw in
; D - 2 takes its boundary at the end of D + 1, the rti's own cycle, and
; cancels the rti, but the late event stands at the end of D + 2. No packet of
; kb_free issues, and the trap handler reads ESTATUS 0x2 (SEQ_BUSY clear) and
; TRIG_LATE bit 0 set. In the model the ldw (0x009) issues in cycle 12, the
; claim falls in 14, the rti (0x00c) in 15, the trap is taken at the end of 15
; and o_irq rises in 17.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of the late event is compared.
;! background off
;! dma timing
;! trace expect trigger_starts==1
;! trace expect KDROP==0
;! trace expect RETURN==1
;! trace expect kernels_ended==1
;! trace expect precise_entries==1
;! trace expect trap_entries==1
;! trace expect returns_checked==1
.apb 0x004 0
.apb 0x810 0x80000000
.apb 0x840 12
.apb 0x844 0
.apb 0x848 (kb_free<<7)|4
.apb 0x824 1

    movi r3, 1
    ibpf kb_free || movi r4, trap_handler
    movi r50, 0 || movi r60, after
    vmov.w v1, r3 || csrw TVEC, r4
    csrw ESTATUS, r50
    csrw EPC, r60
    csrw ESEQ, r0
    vrel
    nop
    ldw r51, [r0+2]
    nop
    nop
    rti
    nop

; target of the cancelled rti
after:
    halt

.org 0x100
.kernel kb_free
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    nop
.endkernel

.org 0x300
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
