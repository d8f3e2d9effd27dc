; -----------------------------------------------------------------------------
; trig_edge_irq.s : interrupt boundaries around a trigger start
; -----------------------------------------------------------------------------

; Line 1 rises so that the interrupt boundary falls at the end of D, D + 1,
; D + 2, D + 4 and D + 5, where D is the decision cycle of entry 0. Up to D + 2
; the window already blocks D, so the start is refused, late at the end of D,
; and not traced. At D + 4 the start is claimed and cancelled, late at the end
; of D + 2, with KSTART, KDROP and the ENTRY. At D + 5 the first packet has
; issued in D + 2 and stored, and the entry suspends the kernel at its second
; packet (ESEQ 0x08002901), which the rti resumes. The handler stores ESTATUS,
; CAUSE, EPC, ESEQ, TRIG_LATE and IRQ_PENDING of each trial.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of every late event is compared: o_irq
; rises in the cycle after the event.
;! background off
;! dma timing
;! trace expect trigger_starts==2
;! trace expect KDROP==1
;! trace expect interrupt_entries==5
;! trace expect kernel_resumes==1
.apb 0x810 0x80000000
.stim 34 irq 1 1
.stim 35 irq 1 0
.stim 127 irq 1 1
.stim 128 irq 1 0
.stim 220 irq 1 1
.stim 221 irq 1 0
.stim 314 irq 1 1
.stim 315 irq 1 0
.stim 407 irq 1 1
.stim 408 irq 1 0

    movi r4, irq_base || movi r5, 2
    ibpf kb_trig
    csrw IVEC, r4 || movi r2, 0x800
    csrw IRQ_ENABLE, r5 || movi r3, 7
    csrw VA_ADDR0, r2 || movi r6, 1
    csrw STATUS, r6 || movi r20, 0x100
    vmov.w v1, r3
    vrel

; boundary at the end of D
    trig.arm q0, 35, kb_trig
    loop lp0, 60, spin0, spin0
    nop
    nop
spin0:
    nop
    wait
    csrr r10, BCQ_COUNT
    addi r2, r2, 256
    stw r10, [r20+24]
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    vrel

; boundary at the end of D + 1
    trig.arm q0, 127, kb_trig
    loop lp0, 60, spin1, spin1
    nop
    nop
spin1:
    nop
    wait
    csrr r10, BCQ_COUNT
    addi r2, r2, 256
    stw r10, [r20+24]
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    vrel

; boundary at the end of D + 2
    trig.arm q0, 219, kb_trig
    loop lp0, 60, spin2, spin2
    nop
    nop
spin2:
    nop
    wait
    csrr r10, BCQ_COUNT
    addi r2, r2, 256
    stw r10, [r20+24]
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    vrel

; boundary at the end of D + 4
    trig.arm q0, 311, kb_trig
    loop lp0, 60, spin3, spin3
    nop
    nop
spin3:
    nop
    wait
    csrr r10, BCQ_COUNT
    addi r2, r2, 256
    stw r10, [r20+24]
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    vrel

; boundary at the end of D + 5
    trig.arm q0, 403, kb_trig
    loop lp0, 60, spin4, spin4
    nop
    nop
spin4:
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
irq_base:
    nop

.org 0x404
line1:
    csrr r30, ESTATUS
    csrr r31, CAUSE
    csrr r32, EPC
    csrr r33, ESEQ
    csrr r34, TRIG_LATE
    csrr r35, IRQ_PENDING
    stw r30, [r20+0]
    stw r31, [r20+4]
    stw r32, [r20+8]
    stw r33, [r20+12]
    stw r34, [r20+16]
    stw r35, [r20+20]
    csrw TRIG_LATE, r34
    csrw IRQ_PENDING, r35
    rti

.check 0x10100 160
.check 0x40800 1280
