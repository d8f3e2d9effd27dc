; -----------------------------------------------------------------------------
; trig_edge_rti_d1_halt_d2.s : rti in D + 1 and a halt request in D + 2
; -----------------------------------------------------------------------------

; Entry 0 claims kb_free in cycle D while the top-level program runs in loose
; mode with the sequencer idle. An rti with ESTATUS.MODE tight issues in D + 1
; and ends the claimed kernel, and a CTRL.HALT write puts a debug halt request
; in D + 2, whose window blocks D + 2. The rti cancels the start, which is late
; at the end of D + 2, no packet of kb_free issues, and the trace has KSTART,
; the RETURN that ends the kernel and the HALT, with no KDROP. The core halts
; ahead of the rti's target (START_PC 0x00e, DBG_CAUSE HALT), and RUN lets it
; store TRIG_LATE, IRQ_PENDING and STATUS. In the model the claim falls in
; cycle 14, the rti (0x00c) in 15, o_irq rises in 17 and o_halted in 22.
;
; IRQ_OUT_EN puts IRQ_PENDING bit 31 on o_irq, and the timed DMA mode logs its
; changes as O events, so the cycle of the late event is compared.
;! background off
;! dma timing
;! trace expect trigger_starts==1
;! trace expect KDROP==0
;! trace expect RETURN==1
;! trace expect kernels_ended==1
;! trace expect returns_checked==1
;! trace expect returns_beside_kernel==0
;! trace expect HALT==2
.apb 0x810 0x80000000
.apb 0x840 12
.apb 0x844 0
.apb 0x848 (kb_free<<7)|4
.apb 0x824 1
.stim 15 apb 004 00000002
.stim 50 apbr 070
.stim 52 apbr 014
.stim 60 apb 004 00000001

    movi r3, 1
    ibpf kb_free
    movi r50, 0 || movi r60, after
    vmov.w v1, r3
    csrw ESTATUS, r50
    csrw EPC, r60
    csrw ESEQ, r0
    vrel
    nop
    nop
    nop
    nop
    rti
    nop

after:
    csrr r8, STATUS
    wait
    csrr r9, TRIG_LATE
    csrr r10, IRQ_PENDING
    csrr r11, STATUS
    stw r8, [r0+0x100]
    stw r9, [r0+0x104]
    stw r10, [r0+0x108]
    stw r11, [r0+0x10c]
    halt

.org 0x100
.kernel kb_free
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    nop
.endkernel

.check 0x10100 16
