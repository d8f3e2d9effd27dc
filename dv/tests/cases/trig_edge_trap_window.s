; -----------------------------------------------------------------------------
; trig_edge_trap_window.s : precise trap closes an interrupt window after a claim
; -----------------------------------------------------------------------------

; In each trial a misaligned ldw issued in D - 1 takes its trap boundary at the
; end of D + 2, while line 1 rises in D or D + 1, so that its window blocks
; issue in D + 2 with the boundary due at the end of D + 3 or D + 4. Claims
; in D = 33 (first packet free, line in D), 112 (free, line in D + 1) and 191
; (first packet holds on an empty pop, line in D) are cancelled in D + 2 and
; late at the end of D + 2, so o_irq rises in D + 3. The trace has KSTART and
; the trap's ENTRY with no KDROP. The handler stores ESTATUS, which reads 0x3
; (IE, loose, SEQ_BUSY clear for the late start), STATUS, CAUSE, EPC, TRIG_LATE and IRQ_PENDING
; (0x80000002, line 1 still pending). Line 1 is taken after the handler's
; rti. In the last trial line 1 rises in D - 1, so its window blocks D = 274
; itself and the due entry is refused with no KSTART, late at the end of D,
; and ESTATUS reads 0x3.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of every late event is compared: o_irq
; rises in the cycle after the event.
;! background off
;! dma timing
;! trace expect trigger_starts==3
;! trace expect KDROP==0
;! trace expect precise_entries==4
;! trace expect interrupt_entries==4
.apb 0x004 0
.apb 0x810 0x80000000
.stim 33 irq 1 1
.stim 34 irq 1 0
.stim 113 irq 1 1
.stim 114 irq 1 0
.stim 191 irq 1 1
.stim 192 irq 1 0
.stim 273 irq 1 1
.stim 274 irq 1 0

    movi r4, trap_handler || movi r2, 0x800
    ibpf kb_trig
    ibpf kb_held
    csrw TVEC, r4 || movi r5, irq_base
    csrw IVEC, r5 || movi r6, 2
    csrw IRQ_ENABLE, r6 || movi r3, 7
    csrw VA_ADDR0, r2 || movi r20, 0x100
    vmov.w v1, r3 || movi r42, 0x3000
    movi r1, 1 || movi r43, 0
    movhi r43, 0x8000
    csrw STATUS, r1
    vrel

; line in D, boundary of the ldw at the end of D + 2
    trig.arm q0, 31, kb_trig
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
    stw r10, [r20+44]
    csrw VA_ADDR0, r2 || addi r20, r20, 64
    vrel

; line in D + 1
    trig.arm q0, 110, kb_trig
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
    stw r10, [r20+44]
    csrw VA_ADDR0, r2 || addi r20, r20, 64
    vrel

; line in D, first packet held
    trig.arm q0, 189, kb_held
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
    stw r10, [r20+44]
    csrw VA_ADDR0, r2 || addi r20, r20, 64
    cmpi.eq p1, r10, 0
    (p1) br next_210
    csrr r11, BCQ_DATA
next_210:
    vrel

; line in D - 1, entry refused
    trig.arm q0, 272, kb_trig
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
    stw r10, [r20+44]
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

    ; clear line 31 alone, so that line 1 is still taken after the rti
    csrw IRQ_PENDING, r43
    csrw EPC, r33
    nop
    nop
    nop
    rti

.org 0x440
irq_base:
    nop

.org 0x444
line1:
    csrr r36, ESTATUS
    csrr r37, CAUSE
    csrr r38, EPC
    csrr r39, ESEQ
    csrr r40, IRQ_PENDING
    stw r36, [r20+24]
    stw r37, [r20+28]
    stw r38, [r20+32]
    stw r39, [r20+36]
    stw r40, [r20+40]
    rti

.check 0x10100 256
.check 0x40800 1024
