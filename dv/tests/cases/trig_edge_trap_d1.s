; -----------------------------------------------------------------------------
; trig_edge_trap_d1.s : precise trap boundary one cycle after a claim
; -----------------------------------------------------------------------------

; Entry 0 is claimed in cycle D (33 in the model), and a misaligned ldw issued
; in D - 2 takes its trap boundary at the end of D + 1. The first packet does
; not issue in the kill cycle D + 2: the ENTRY has k_pos 0 and k_drop 0, there
; is no KDROP, ESTATUS reads 0x2 and the entry is late. The start is
; cancelled in D + 2 and the late event takes effect at the end of D + 2, so
; o_irq rises in D + 3.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of every late event is compared: o_irq
; rises in the cycle after the event.
;! background off
;! dma timing
;! trace expect trigger_starts==1
;! trace expect KDROP==0
;! trace expect precise_entries==1
.apb 0x004 0
.apb 0x810 0x80000000

    movi r4, trap_handler || movi r2, 0x800
    ibpf kb_trig
    csrw TVEC, r4 || movi r3, 7
    csrw VA_ADDR0, r2 || movi r20, 0x100
    vmov.w v1, r3 || movi r42, 0x3000
    nop
    vrel

; boundary at the end of D + 1
    trig.arm q0, 31, kb_trig
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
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
    nop
    nop
    nop
    wait
    csrr r10, BCQ_COUNT
    addi r2, r2, 256
    stw r10, [r20+24]
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    vrel
    halt

.org 0x100
.kernel kb_trig
    valu.add.w v2, v1, v1 || vst.w [va0+0], v1
    vst.w [va0+64], v1
.endkernel

.org 0x400
trap_handler:
    csrr r30, ESTATUS
    csrr r31, CAUSE
    csrr r32, EPC
    csrr r33, BCQ_COUNT
    csrr r34, TRIG_LATE
    csrr r35, IRQ_PENDING
    stw r30, [r20+0]
    stw r31, [r20+4]
    stw r32, [r20+8]
    stw r33, [r20+12]
    stw r34, [r20+16]
    stw r35, [r20+20]
    csrw TRIG_LATE, r34 || addi r32, r32, 1
    csrw IRQ_PENDING, r35
    csrw EPC, r32
    nop
    nop
    nop
    rti

.check 0x10100 32
.check 0x40800 256
