; -----------------------------------------------------------------------------
; trig_edge_rti.s : trigger decisions around a handler's rti
; -----------------------------------------------------------------------------

; Each trial enters the line 1 handler from loose mode with the sequencer idle,
; and the handler returns with an rti in cycle r to a run of csrr of TRIG_LATE
; in consecutive cycles from r + 3. Entry 0 falls due in r - 1, r, r + 1,
; r + 2, r + 3, r + 5 and r + 6. Every decision up to r + 3 still finds
; STATUS.HANDLER set, so the start is refused, late at the end of its own
; cycle, and not traced. In the r + 3 trial the csrr in D reads 0 and the one
; in D + 1 reads 1, and o_irq rises in D + 1 in every trial. The decisions in
; r + 5 and r + 6 start the kernel.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of every late event is compared: o_irq
; rises in the cycle after the event.
;! background off
;! dma timing
;! trace expect trigger_starts==2
;! trace expect KDROP==0
;! trace expect interrupt_entries==7
;! trace expect returns_checked==7
.apb 0x810 0x80000000
.stim 22 irq 1 1
.stim 23 irq 1 0
.stim 72 irq 1 1
.stim 73 irq 1 0
.stim 122 irq 1 1
.stim 123 irq 1 0
.stim 172 irq 1 1
.stim 173 irq 1 0
.stim 222 irq 1 1
.stim 223 irq 1 0
.stim 272 irq 1 1
.stim 273 irq 1 0
.stim 324 irq 1 1
.stim 325 irq 1 0

    movi r4, irq_base || movi r5, 2
    ibpf kb_trig
    csrw IVEC, r4 || movi r2, 0x800
    csrw IRQ_ENABLE, r5 || movi r3, 7
    csrw VA_ADDR0, r2 || movi r6, 1
    csrw STATUS, r6 || movi r20, 0x100
    vmov.w v1, r3
    vrel

; due in r - 1
    movi r61, back0
    trig.arm q0, 31, kb_trig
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

; due in r
    movi r61, back1
    trig.arm q0, 82, kb_trig
    loop lp0, 40, spin1, spin1
    nop
    nop
spin1:
    nop
back1:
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

; due in r + 1
    movi r61, back2
    trig.arm q0, 133, kb_trig
    loop lp0, 40, spin2, spin2
    nop
    nop
spin2:
    nop
back2:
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

; due in r + 2
    movi r61, back3
    trig.arm q0, 184, kb_trig
    loop lp0, 40, spin3, spin3
    nop
    nop
spin3:
    nop
back3:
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

; due in r + 3
    movi r61, back4
    trig.arm q0, 235, kb_trig
    loop lp0, 40, spin4, spin4
    nop
    nop
spin4:
    nop
back4:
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

; due in r + 5
    movi r61, back5
    trig.arm q0, 287, kb_trig
    loop lp0, 40, spin5, spin5
    nop
    nop
spin5:
    nop
back5:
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

; due in r + 6
    movi r61, back6
    trig.arm q0, 340, kb_trig
    loop lp0, 40, spin6, spin6
    nop
    nop
spin6:
    nop
back6:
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

.check 0x10100 224
.check 0x40800 1792
