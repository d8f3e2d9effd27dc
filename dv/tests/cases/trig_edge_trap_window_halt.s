; -----------------------------------------------------------------------------
; trig_edge_trap_window_halt.s : precise trap closes a debug halt window
; -----------------------------------------------------------------------------

; In each trial a misaligned ldw issued in D - 1 takes its trap boundary at the
; end of D + 2, while a CTRL.HALT write in D or D + 1 opens a debug window that
; blocks issue in D + 2 with its boundary due at the end of D + 3 or D + 4.
; Claims in D = 30 (first packet free, write in D), 102 (free, write in
; D + 1) and 175 (first packet holds on an empty pop, write in D) are
; cancelled in D + 2 and late at the end of D + 2, so o_irq rises in D + 3.
; The trace has KSTART and the trap's ENTRY with no KDROP. The halt request
; opens a new window after the entry, so the core halts at the handler's first
; packet, and RUN resumes it. The handler stores ESTATUS, which reads 0x2
; (loose, SEQ_BUSY clear for the late start), STATUS, CAUSE, EPC, TRIG_LATE and IRQ_PENDING. In
; the last trial the write comes in D - 1, so its window blocks D = 251 itself
; and the due entry is refused with no KSTART, late at the end of D, and
; ESTATUS reads 0x2.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of every late event is compared: o_irq
; rises in the cycle after the event.
;! background off
;! dma timing
;! trace expect trigger_starts==3
;! trace expect KDROP==0
;! trace expect precise_entries==4
;! trace expect halts==5
.apb 0x004 0
.apb 0x810 0x80000000
.stim 30 apb 004 00000002
.stim 41 apbr 070
.stim 43 apb 004 00000001
.stim 103 apb 004 00000002
.stim 114 apbr 070
.stim 116 apb 004 00000001
.stim 175 apb 004 00000002
.stim 186 apbr 070
.stim 188 apb 004 00000001
.stim 250 apb 004 00000002
.stim 261 apbr 070
.stim 263 apb 004 00000001

    movi r4, trap_handler || movi r2, 0x800
    ibpf kb_trig
    ibpf kb_held
    csrw TVEC, r4 || movi r3, 7
    csrw VA_ADDR0, r2 || movi r20, 0x100
    vmov.w v1, r3 || movi r42, 0x3000
    movi r43, 0
    movhi r43, 0x8000
    vrel

; write in D, boundary of the ldw at the end of D + 2
    trig.arm q0, 28, kb_trig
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
    csrw VA_ADDR0, r2 || addi r20, r20, 64
    vrel

; write in D + 1
    trig.arm q0, 100, kb_trig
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
    csrw VA_ADDR0, r2 || addi r20, r20, 64
    vrel

; write in D, first packet held
    trig.arm q0, 173, kb_held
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
    csrw VA_ADDR0, r2 || addi r20, r20, 64
    cmpi.eq p1, r10, 0
    (p1) br next_210
    csrr r11, BCQ_DATA
next_210:
    vrel

; write in D - 1, entry refused
    trig.arm q0, 249, kb_trig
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
    csrw VA_ADDR0, r2 || addi r20, r20, 64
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

.org 0x400
trap_handler:
    csrr r30, ESTATUS
    csrr r31, STATUS
    csrr r32, CAUSE
    csrr r33, EPC
    csrr r34, TRIG_LATE
    csrr r35, IRQ_PENDING
    stw r30, [r20+0]
    stw r31, [r20+4]
    stw r32, [r20+8]
    stw r33, [r20+12]
    stw r34, [r20+16]
    stw r35, [r20+20]
    csrw TRIG_LATE, r34 || addi r33, r33, 1
    csrw IRQ_PENDING, r43
    csrw EPC, r33
    nop
    nop
    nop
    rti

.check 0x10100 256
.check 0x40800 1024
