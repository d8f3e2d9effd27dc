; -----------------------------------------------------------------------------
; trig_edge_dec.s : SU decode traps around a trigger claim
; -----------------------------------------------------------------------------

; A LOOSE_VECTOR decode trap of the SU in cycle t of each trial, where D is the
; entry's decision cycle. With t = D - 1 the window blocks D, so the start is
; refused and late at the end of D. With t = D and t = D + 1 the window blocks
; D + 2: the start is claimed and cancelled, late at the end of D + 2, and the
; trace has KSTART, KDROP and the ENTRY. With t = D + 2 the first packet
; issues beside the trap and stores, ESTATUS shows SEQ_BUSY, and the trap ends
; the kernel (ENTRY k_pos 1). Held on an empty pop in D + 2, the start is
; still made and not late, and the trap discards the held packet.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of every late event is compared: o_irq
; rises in the cycle after the event.
;! background off
;! dma timing
;! trace expect trigger_starts==4
;! trace expect KDROP==2
;! trace expect trap_entries==5
.apb 0x004 0
.apb 0x810 0x80000000

    movi r4, trap_handler || movi r2, 0x800
    ibpf kb_trig
    ibpf kb_held
    csrw TVEC, r4 || movi r3, 7
    csrw VA_ADDR0, r2 || movi r20, 0x100
    vmov.w v1, r3 || movi r42, 0x3000
    nop
    vrel

; decode trap in D - 1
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
    nop
    nop
    nop
    nop
    vmov.w v3, r3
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
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    vrel

; decode trap in D
    trig.arm q0, 92, kb_trig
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
    nop
    vmov.w v3, r3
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
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    vrel

; decode trap in D + 1
    trig.arm q0, 153, kb_trig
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
    nop
    vmov.w v3, r3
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
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    vrel

; decode trap in D + 2
    trig.arm q0, 214, kb_trig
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
    nop
    vmov.w v3, r3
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
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    vrel

; decode trap in D + 2, held
    trig.arm q0, 276, kb_held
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
    nop
    vmov.w v3, r3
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
    csrw VA_ADDR0, r2 || addi r20, r20, 32
    cmpi.eq p1, r10, 0
    (p1) br next4
    csrr r11, BCQ_DATA
next4:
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
    csrr r31, CAUSE
    csrr r32, EPC
    csrr r33, BCQ_COUNT
    csrr r34, TRIG_LATE
    csrr r35, IRQ_PENDING
    stw r30, [r20+0]
    stw r31, [r20+4]
    stw r32, [r20+8]
    stw r33, [r20+12]
    stw r34, [r20+16]
    stw r35, [r20+20]
    csrw TRIG_LATE, r34 || addi r32, r32, 1
    csrw IRQ_PENDING, r35
    csrw EPC, r32
    nop
    nop
    nop
    rti

.check 0x10100 160
.check 0x40800 1280
