; -----------------------------------------------------------------------------
; trig_edge_halt_held.s : debug halt boundaries around a held trigger start
; -----------------------------------------------------------------------------

; As trig_edge_halt, with kb_held, whose first packet pops the empty queue and
; holds from D + 2, and with boundaries at the end of D to D + 2, D + 4, D + 5
; and D + 6. At D + 5 and D + 6 the start is made and not late, the HALT
; packet reports the kernel at its first packet, and RUN resumes it. It issues
; once the top-level program pushes a word.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of every late event is compared: o_irq
; rises in the cycle after the event.
;! background off
;! dma timing
;! trace expect trigger_starts==3
;! trace expect KDROP==1
;! trace expect halts==7
.apb 0x810 0x80000000
.stim 34 apb 004 00000002
.stim 45 apbr 070
.stim 47 apb 004 00000001
.stim 133 apb 004 00000002
.stim 144 apbr 070
.stim 146 apb 004 00000001
.stim 232 apb 004 00000002
.stim 243 apbr 070
.stim 245 apb 004 00000001
.stim 332 apb 004 00000002
.stim 343 apbr 070
.stim 345 apb 004 00000001
.stim 431 apb 004 00000002
.stim 442 apbr 070
.stim 444 apb 004 00000001
.stim 538 apb 004 00000002
.stim 549 apbr 070
.stim 551 apb 004 00000001

    movi r2, 0x800 || movi r3, 7
    ibpf kb_held
    csrw VA_ADDR0, r2 || movi r20, 0x100
    vmov.w v1, r3
    nop
    nop
    nop
    vrel

; boundary at the end of D
    trig.arm q0, 35, kb_held
    loop lp0, 60, spin0, spin0
    nop
    nop
spin0:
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
    (p1) br next0
    csrr r11, BCQ_DATA
next0:
    vrel

; boundary at the end of D + 1
    trig.arm q0, 133, kb_held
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

; boundary at the end of D + 2
    trig.arm q0, 231, kb_held
    loop lp0, 60, spin2, spin2
    nop
    nop
spin2:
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
    (p1) br next2
    csrr r11, BCQ_DATA
next2:
    vrel

; boundary at the end of D + 4
    trig.arm q0, 329, kb_held
    loop lp0, 60, spin3, spin3
    nop
    nop
spin3:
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
    (p1) br next3
    csrr r11, BCQ_DATA
next3:
    vrel

; boundary at the end of D + 5
    trig.arm q0, 427, kb_held
    loop lp0, 60, spin4, spin4
    nop
    nop
spin4:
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
    (p1) br next4
    csrr r11, BCQ_DATA
next4:
    vrel

; boundary at the end of D + 6
    trig.arm q0, 533, kb_held
    loop lp0, 60, spin5, spin5
    nop
    nop
spin5:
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
    (p1) br next5
    csrr r11, BCQ_DATA
next5:
    vrel
    halt

.org 0x110
.kernel kb_held
    valu.add.w v2, v1, bcq || vst.w [va0+0], v1
    vst.w [va0+64], v1
.endkernel

.check 0x10100 192
.check 0x40800 1536
