; -----------------------------------------------------------------------------
; cnt_coupling_pop_halt.s : hold counters of a COUPLING trap that halts the core
; -----------------------------------------------------------------------------

    movi r2, 0x0101
    vmov.w v1, r2
    ibpf kb_pop_first
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop

; the core halts at the trap, so the counters are read after the halt
    start_l kb_pop_first
    wait
    halt

.org 0x300
.kernel kb_pop_first
    valu.add.w v2, v1, bcq
    valu.add.w v3, v1, v1
.endkernel
