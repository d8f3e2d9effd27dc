; -----------------------------------------------------------------------------
; couple_prefetch_overlap.s : an accepted prefetch evicts the kernels it overlaps
; -----------------------------------------------------------------------------

    movi r1, 0x0011 || movi r2, 0x0022
    vmov.w v1, r1 || vmov.w v2, r2 || movi r3, 0x0400
    csrw VA_ADDR0, r3 || movi r9, 0

; kb_a becomes resident
    start_l kb_a
    wait

; kb_b shares I-Buff entries with kb_a, so kb_a leaves the table at once
    ibpf kb_b
    start_l kb_b
    wait
    start_l kb_a
    wait

; a prefetch of the resident kb_a replaces it, and start_l holds until it is back
    ibpf kb_a
    start_l kb_a
    addi r9, r9, 1
    wait
    vst.w [va0+0], v3
    vst.w [va0+64], v4
    halt

.org 0x100
.kernel kb_a
    valu.add.w v3, v1, v2
    valu.add.w v1, v1, v2
    nop
    nop
    nop
.endkernel

.org 0x182
.kernel kb_b
    valu.sub.w v4, v2, v1
    nop
    nop
.endkernel

.check 0x40400 128
