; -----------------------------------------------------------------------------
; trig_edge_first_decode.s : decode cause in the first packet of a trigger start
; -----------------------------------------------------------------------------

; Entry 0 claims kb_dec in cycle D while the top-level program runs in loose
; mode with the sequencer idle, and the kernel's first packet holds a reserved
; V0 opcode beside a vst. No rti, window or trap stops the start, so it is
; confirmed in D + 2 and is not late. The first packet raises an ILLEGAL
; decode trap in D + 2 instead of issuing, and the boundary at the end of
; D + 5 ends the kernel. The trap handler reads ESTATUS 0xa (loose, SEQ_BUSY
; set), CAUSE 1, TRIG_LATE and IRQ_PENDING clear and EPC at the SU's next
; packet, no vst of kb_dec reaches the VMEM, and o_irq stays low. The trace has
; KSTART and then the ENTRY, with no KDROP. In the model the claim falls in
; cycle 17 and the trap is taken at the end of 22 with EPC 0x011.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so a late event would show in the commit log.
;! background off
;! dma timing
;! trace expect trigger_starts==1
;! trace expect KDROP==0
;! trace expect RETURN==0
;! trace expect trap_entries==1
;! trace expect precise_entries==0
.apb 0x004 0
.apb 0x810 0x80000000
.apb 0x840 15
.apb 0x844 0
.apb 0x848 (kb_dec<<7)|3
.apb 0x824 1

    movi r4, trap_handler || movi r2, 0x800
    ibpf kb_dec
    csrw TVEC, r4 || movi r5, 0x5a17
    csrw VA_ADDR0, r2
    vmov.w v2, r5
    vrel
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
    halt

; the reserved V0 opcode is the decode cause
.org 0x100
.kernel kb_dec
    raw.v0 0x94000000 || vst.4.w [va0+0], v2
    vst.4.w [va0+4], v2
    vst.4.w [va0+8], v2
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
