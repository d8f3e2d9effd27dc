; -----------------------------------------------------------------------------
; couple_bcq_kernel.s : the SU feeds kernels through the queue across kernels
; -----------------------------------------------------------------------------

    movi r1, 0x0011 || movi r2, 0x0400
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    movi r3, 1 || movi r4, 2
    movi r5, 3 || movi r6, 0x0500
    bpush r3
    bpush r4
    bpush r6
    bpush r5
    start_l kb_pop
    bpush r3
    bpush r4
    wait

; the second kernel pops the words that the first left
    start_l kb_pop2
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v4
    vst.w [va1+0], v5
    csrr r7, BCQ_COUNT
    nop
    stw r7, [r0+0x100]
    halt

.org 0x300
.kernel kb_pop
    valu.add.w v2, v1, bcq
    valu.sub.w v3, v1, bcq
    bpop va1
    valu.add.w v4, v1, bcq
.endkernel

.kernel kb_pop2
    valu.add.w v5, v1, bcq
    nop
.endkernel

.check 0x10100 8
.check 0x40400 256
