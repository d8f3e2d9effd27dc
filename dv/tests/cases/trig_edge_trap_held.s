; -----------------------------------------------------------------------------
; trig_edge_trap_held.s : precise traps after a claim whose first packet holds
; -----------------------------------------------------------------------------

; Each trial claims kb_held in its decision cycle D. The kernel's first packet
; pops the empty queue, so it holds from D + 2, and a misaligned ldw takes its
; trap boundary at the end of D + 2, D + 3 and D + 4. The start counts as
; made: no late event, ESTATUS reads 0xa (loose, SEQ_BUSY set), and the trap
; ends the kernel before its first packet. The trace has KSTART and the
; ENTRY (k_pos 0, k_drop 0) with no KDROP. The held pop is discarded, so the
; word pushed after the handler stays in the queue.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of every late event is compared: o_irq
; rises in the cycle after the event.
;! background off
;! dma timing
;! trace expect trigger_starts==3
;! trace expect KDROP==0
;! trace expect precise_entries==3
.apb 0x004 0
.apb 0x810 0x80000000

    movi r4, trap_handler || movi r2, 0x800
    ibpf kb_held
    csrw TVEC, r4 || movi r3, 7
    csrw VA_ADDR0, r2 || movi r20, 0x100
    vmov.w v1, r3 || movi r42, 0x3000
    nop
    vrel

; boundary at the end of D + 2, held
    trig.arm q0, 30, kb_held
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
    bpush r3
    nop
    nop
    nop
    wait
    csrr r10, BCQ_COUNT
    addi r2, r2, 256
    stw r10, [r20+24]
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    cmpi.eq p1, r10, 0
    (p1) br next0
    csrr r11, BCQ_DATA
next0:
    vrel

; boundary at the end of D + 3, held
    trig.arm q0, 98, kb_held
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
    bpush r3
    nop
    nop
    nop
    wait
    csrr r10, BCQ_COUNT
    addi r2, r2, 256
    stw r10, [r20+24]
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    cmpi.eq p1, r10, 0
    (p1) br next1
    csrr r11, BCQ_DATA
next1:
    vrel

; boundary at the end of D + 4, held
    trig.arm q0, 166, kb_held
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
    bpush r3
    nop
    nop
    nop
    wait
    csrr r10, BCQ_COUNT
    addi r2, r2, 256
    stw r10, [r20+24]
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    cmpi.eq p1, r10, 0
    (p1) br next2
    csrr r11, BCQ_DATA
next2:
    vrel
    halt

.org 0x110
.kernel kb_held
    valu.add.w v2, v1, bcq || vst.w [va0+0], v1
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

.check 0x10100 96
.check 0x40800 768
