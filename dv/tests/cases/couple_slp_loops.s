; -----------------------------------------------------------------------------
; couple_slp_loops.s : nested sequencer loops with a shared END
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0400
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vmov.w v2, r0 || vmov.w v3, r0
    start_l kb_nest
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    halt

.org 0x40
.kernel kb_nest
    loop lp0, 3, outer, inner_end
    nop
    nop
outer:
    loop lp1, 4, inner, inner_end
    valu.add.w v3, v3, v1
    nop
    nop
    nop
inner:
    nop
    nop
    nop
inner_end:
    valu.add.w v2, v2, v1
.endkernel

.check 0x40400 128
