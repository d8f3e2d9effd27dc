; -----------------------------------------------------------------------------
; trig_edge_halt.s : debug halt boundaries around a trigger start
; -----------------------------------------------------------------------------

; A CTRL.HALT write over the APB puts the debug halt boundary at the end of D,
; D + 1, D + 2, D + 4 and D + 5, where D is the decision cycle of entry 0, and
; RUN follows each halt. The outcomes are those of an interrupt boundary: up
; to D + 2 the start is refused and late at the end of D, at D + 4 it is
; claimed, cancelled and late at the end of D + 2 (KSTART, KDROP, HALT with no
; kernel), and at D + 5 the first packet has issued and the halt keeps the
; kernel, which RUN resumes at its second packet. DBG_CAUSE reads HALT.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of every late event is compared: o_irq
; rises in the cycle after the event.
;! background off
;! dma timing
;! trace expect trigger_starts==2
;! trace expect KDROP==1
;! trace expect halts==6
.apb 0x810 0x80000000
.stim 34 apb 004 00000002
.stim 45 apbr 070
.stim 47 apb 004 00000001
.stim 126 apb 004 00000002
.stim 137 apbr 070
.stim 139 apb 004 00000001
.stim 218 apb 004 00000002
.stim 229 apbr 070
.stim 231 apb 004 00000001
.stim 311 apb 004 00000002
.stim 322 apbr 070
.stim 324 apb 004 00000001
.stim 403 apb 004 00000002
.stim 414 apbr 070
.stim 416 apb 004 00000001

    movi r2, 0x800 || movi r3, 7
    ibpf kb_trig
    csrw VA_ADDR0, r2 || movi r20, 0x100
    vmov.w v1, r3
    nop
    nop
    nop
    vrel

; boundary at the end of D
    trig.arm q0, 35, kb_trig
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

; boundary at the end of D + 1
    trig.arm q0, 126, kb_trig
    loop lp0, 60, spin1, spin1
    nop
    nop
spin1:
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

; boundary at the end of D + 2
    trig.arm q0, 217, kb_trig
    loop lp0, 60, spin2, spin2
    nop
    nop
spin2:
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

; boundary at the end of D + 4
    trig.arm q0, 308, kb_trig
    loop lp0, 60, spin3, spin3
    nop
    nop
spin3:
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

; boundary at the end of D + 5
    trig.arm q0, 399, kb_trig
    loop lp0, 60, spin4, spin4
    nop
    nop
spin4:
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
    halt

.org 0x100
.kernel kb_trig
    valu.add.w v2, v1, v1 || vst.w [va0+0], v1
    vst.w [va0+64], v1
.endkernel

.check 0x10100 160
.check 0x40800 1280
