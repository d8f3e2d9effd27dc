; -----------------------------------------------------------------------------
; trig_edge_rti_r4.s : trigger decision in the commit cycle of an rti
; -----------------------------------------------------------------------------

; The handler's rti issues in cycle r and entry 0 falls due in r + 4, the
; commit cycle that restores STATUS.HANDLER. The decision reads HANDLER as the
; register holds it at the start of r + 4, still set, so the start is refused,
; the entry is late at the end of r + 4 and the kernel never stores.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of every late event is compared: o_irq
; rises in the cycle after the event.
;! background off
;! dma timing
;! trace expect trigger_starts==0
;! trace expect KDROP==0
;! trace expect interrupt_entries==1
.apb 0x810 0x80000000
.stim 22 irq 1 1
.stim 23 irq 1 0

    movi r4, irq_base || movi r5, 2
    ibpf kb_trig
    csrw IVEC, r4 || movi r2, 0x800
    csrw IRQ_ENABLE, r5 || movi r3, 7
    csrw VA_ADDR0, r2 || movi r6, 1
    csrw STATUS, r6 || movi r20, 0x100
    vmov.w v1, r3
    vrel

; due in r + 4
    movi r61, back0
    trig.arm q0, 36, kb_trig
    loop lp0, 40, spin0, spin0
    nop
    nop
spin0:
    nop
back0:
    csrr r40, TRIG_LATE
    csrr r41, TRIG_LATE
    csrr r42, TRIG_LATE
    csrr r43, TRIG_LATE
    csrr r44, TRIG_LATE
    csrr r45, TRIG_LATE
    csrr r46, TRIG_LATE
    csrr r47, STATUS
    nop
    wait
    stw r40, [r20+0]
    stw r41, [r20+4]
    stw r42, [r20+8]
    stw r43, [r20+12]
    stw r44, [r20+16]
    stw r45, [r20+20]
    stw r46, [r20+24]
    stw r47, [r20+28]
    csrr r34, TRIG_LATE
    csrr r35, IRQ_PENDING
    csrw TRIG_LATE, r34
    csrw IRQ_PENDING, r35 || addi r2, r2, 256
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    vrel
    halt

.org 0x100
.kernel kb_trig
    vst.w [va0+0], v1
    vst.w [va0+64], v1
.endkernel

.org 0x400
irq_base:
    nop

.org 0x404
line1:
    csrw EPC, r61
    nop
    nop
    nop
    nop
    nop
rti_point:
    rti

.check 0x10100 32
.check 0x40800 256
