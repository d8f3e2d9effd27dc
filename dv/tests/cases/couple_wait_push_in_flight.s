; -----------------------------------------------------------------------------
; couple_wait_push_in_flight.s : wait beside a pop that a push in flight serves
; -----------------------------------------------------------------------------

    movi r1, 0x0100 || movi r2, 0x0400
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    movi r3, 0x0005
    ibpf kb_pop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    start_l kb_pop
    addi r4, r3, 1
    addi r5, r3, 2
    bpush r3
    wait
    vst.w [va0+0], v2
    halt

.org 0x100
.kernel kb_pop
    valu.add.w v2, v1, bcq
.endkernel

.check 0x40400 64
