; -----------------------------------------------------------------------------
; dbg_wp_trig_d0.s : watchpoint request in the claim cycle of a trigger
; -----------------------------------------------------------------------------

; Watchpoint 0 watches stores to DMEM 0x3000 to 0x3003, and entry 0 falls due
; in cycle D while the top-level program runs in loose mode with the sequencer
; idle. A watched stw issues in D - 3, so its debug halt request comes in D
; and its window blocks D. The start is refused and late at the end of D,
; nothing of it is traced, and the core halts with the sequencer idle
; (DBG_CAUSE WP0, START_PC 0x00e). After RUN the program stores TRIG_LATE and
; IRQ_PENDING. In the model the stw (0x00b) issues in cycle 14, the entry is
; due in 17, o_irq rises in 18 and o_halted in 23.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of the late event is compared.
;! background off
;! dma timing
;! trace expect trigger_starts==0
;! trace expect KDROP==0
;! trace expect HALT==2
.apb 0x810 0x80000000
.apb 0x840 15
.apb 0x844 0
.apb 0x848 (kb_trig<<7)|2
.apb 0x824 1
.apb 0x050 0x3000
.apb 0x054 0x3003
.apb 0x058 2
.stim 50 apbr 070
.stim 52 apbr 014
.stim 60 apb 004 00000001

    movi r42, 0x3000 || movi r5, 0x55
    ibpf kb_trig
    movi r6, 0x66
    nop
    vrel
    nop
    nop
    nop
    nop
    nop
    nop
    stw r5, [r42+0]
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    csrr r33, TRIG_LATE
    csrr r34, IRQ_PENDING
    stw r33, [r0+0x100]
    stw r34, [r0+0x104]
    halt

.org 0x100
.kernel kb_trig
    vmov.w v2, r5
    vmov.w v3, r6
.endkernel

.check 0x10100 8
.check 0x13000 8
