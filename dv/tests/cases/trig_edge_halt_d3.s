; -----------------------------------------------------------------------------
; trig_edge_halt_d3.s : debug halt boundary two cycles after a trigger claim
; -----------------------------------------------------------------------------

; A CTRL.HALT write puts the debug halt boundary at the end of D + 3, so the
; window opens in D + 1 and blocks the first packet in D + 2, with a free and
; with a held first packet. Both starts are claimed, cancelled in D + 2
; (KSTART, KDROP, HALT with no kernel) and late at the end of D + 2, so o_irq
; rises in D + 3.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of every late event is compared: o_irq
; rises in the cycle after the event.
;! background off
;! dma timing
;! trace expect trigger_starts==2
;! trace expect KDROP==2
;! trace expect halts==3
.apb 0x810 0x80000000
.stim 38 apb 004 00000002
.stim 49 apbr 070
.stim 51 apb 004 00000001
.stim 129 apb 004 00000002
.stim 140 apbr 070
.stim 142 apb 004 00000001

    movi r2, 0x800 || movi r3, 7
    ibpf kb_trig
    ibpf kb_held
    csrw VA_ADDR0, r2 || movi r20, 0x100
    vmov.w v1, r3
    nop
    nop
    nop
    vrel

; boundary at the end of D + 3
    trig.arm q0, 36, kb_trig
    loop lp0, 60, spin0, spin0
    nop
    nop
spin0:
    nop
    wait
    csrr r34, TRIG_LATE
    csrr r35, IRQ_PENDING
    stw r34, [r20+16]
    stw r35, [r20+20]
    csrw TRIG_LATE, r34
    csrw IRQ_PENDING, r35
    csrr r10, BCQ_COUNT
    addi r2, r2, 256
    stw r10, [r20+24]
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    vrel

; boundary at the end of D + 3, held
    trig.arm q0, 127, kb_held
    loop lp0, 60, spin1, spin1
    nop
    nop
spin1:
    nop
    bpush r3
    nop
    nop
    nop
    wait
    csrr r34, TRIG_LATE
    csrr r35, IRQ_PENDING
    stw r34, [r20+16]
    stw r35, [r20+20]
    csrw TRIG_LATE, r34
    csrw IRQ_PENDING, r35
    csrr r10, BCQ_COUNT
    addi r2, r2, 256
    stw r10, [r20+24]
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    cmpi.eq p1, r10, 0
    (p1) br next1
    csrr r11, BCQ_DATA
next1:
    vrel
    halt

.org 0x100
.kernel kb_trig
    valu.add.w v2, v1, v1 || vst.w [va0+0], v1
    vst.w [va0+64], v1
.endkernel

.org 0x110
.kernel kb_held
    valu.add.w v2, v1, bcq || vst.w [va0+0], v1
    vst.w [va0+64], v1
.endkernel

.check 0x10100 64
.check 0x40800 512
