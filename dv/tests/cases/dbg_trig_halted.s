; -----------------------------------------------------------------------------
; dbg_trig_halted.s : trigger entries falling due while the core is halted
; -----------------------------------------------------------------------------

; HALT stops the core in the spin loop before entry 0 falls due, and RUN comes
; after it, so entry 0 is late. Entries 1 and 2 fall due at the end of the
; blocked cycles after RUN, whose access phase is cycle 120, and entry 3 falls
; due later and starts its kernel.
.stim 40 apb 004 0000000a
.stim 60 apbr 008
.stim 62 apbr 070
.stim 64 apbr 014
.stim 120 apb 004 00000009

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vmov.w v2, r0 || movi r10, 0x100
    ibpf kb_count
    vrel
    trig.arm q0, 80, kb_count
    trig.arm q1, 119, kb_count
    trig.arm q2, 120, kb_count
    trig.arm q3, 170, kb_count
    movi r6, 200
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
.kernel kb_count
    valu.add.w v2, v2, v1
.endkernel

.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
.check 0x40800 64
