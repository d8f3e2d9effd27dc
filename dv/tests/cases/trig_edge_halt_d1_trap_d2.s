; -----------------------------------------------------------------------------
; trig_edge_halt_d1_trap_d2.s : halt request in D + 1, trap at D + 2
; -----------------------------------------------------------------------------

; Entry 0 claims kb_trig in cycle D while the top-level program runs in loose
; mode with the sequencer idle. A CTRL.HALT write puts the debug halt request
; in D + 1, so its window blocks D + 2 and would close at the end of D + 3,
; but a misaligned ldw in D - 1 closes it with its trap boundary at the end of
; D + 2. The start is cancelled and late at the end of D + 2, the trace has
; KSTART and then the trap's ENTRY with no KDROP, and the trap handler reads
; ESTATUS 0x2 (SEQ_BUSY clear). The halt request is raised again after the
; entry, so the core halts at the handler's first packet (DBG_CAUSE HALT,
; START_PC 0x400) and RUN runs the handler. In the model the ldw (0x00d)
; issues in cycle 16, the claim and the last packet before the window (0x00e)
; fall in 17, the trap is taken at the end of 19, o_irq rises in 20 and
; o_halted in 26.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of the late event is compared.
;! background off
;! dma timing
;! trace expect trigger_starts==1
;! trace expect KDROP==0
;! trace expect precise_entries==1
;! trace expect trap_entries==1
;! trace expect HALT==2
.apb 0x004 0
.apb 0x810 0x80000000
.apb 0x840 15
.apb 0x844 0
.apb 0x848 (kb_trig<<7)|2
.apb 0x824 1
.stim 17 apb 004 00000002
.stim 50 apbr 070
.stim 52 apbr 014
.stim 60 apb 004 00000001

    movi r4, trap_handler || movi r42, 0x3000
    ibpf kb_trig
    csrw TVEC, r4 || movi r5, 0x55
    movi r6, 0x66
    vrel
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
    halt

.org 0x100
.kernel kb_trig
    vmov.w v2, r5
    vmov.w v3, r6
.endkernel

.org 0x400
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
