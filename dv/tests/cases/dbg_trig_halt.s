; -----------------------------------------------------------------------------
; dbg_trig_halt.s : CTRL.HALT between a trigger decision and its first packet
; -----------------------------------------------------------------------------

; entry 0 decides in 41 and its first packet is due in 43. HALT is requested
; in 42, so the start is cancelled and the entry is late.
.stim 41 apb 004 0000000a
.stim 52 apbr 008
.stim 54 apbr 070
.stim 56 apb 004 00000009

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vmov.w v2, r0 || movi r10, 0x100
    ibpf kb_late
    vrel
    trig.arm q0, 39, kb_late
    movi r6, 30
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop
    wait
    csrr r7, TRIG_LATE
    csrr r8, TRIG_ARMED
    csrr r9, IRQ_PENDING
    stw r7, [r10+0]
    stw r8, [r10+4]
    stw r9, [r10+8]
    vst.w [va0+0], v2
    halt

.org 0x100
.kernel kb_late
    valu.add.w v2, v1, v1
.endkernel

.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
.check 0x40800 64
