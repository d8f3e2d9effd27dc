; -----------------------------------------------------------------------------
; couple_empty_pop_loose.s : an empty pop holds the sequencer in loose mode
; -----------------------------------------------------------------------------

    movi r1, 0x0100 || movi r2, 0x0400
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    movi r3, 0x0005 || movi r4, 0x0007
    ibpf kb_wait
    nop
    nop
    nop
    nop
    nop
    nop
    start_l kb_wait

; the kernel waits on its first pop until this push commits
    addi r5, r3, 1
    addi r6, r4, 1
    addi r7, r5, 1
    bpush r3
    addi r8, r6, 2
    bpush r4
    addi r9, r3, 2
    addi r10, r3, 3
    addi r11, r3, 4
    addi r12, r3, 5
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    stw r7, [r0+0x100]
    stw r8, [r0+0x104]
    halt

.org 0x400
.kernel kb_wait
    valu.add.w v2, v1, bcq
    nop
    valu.sub.w v3, v1, bcq
.endkernel

.check 0x10100 8
.check 0x40400 128
