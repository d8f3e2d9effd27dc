; -----------------------------------------------------------------------------
; couple_resident_full_overlap.s : landing in a full table beside an overlap
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vmov.w v2, r0 || vmov.w v3, r0
    vmov.w v4, r0 || vmov.w v5, r0

; fill the table, kb_a oldest
    ibpf kb_a
    ibpf kb_b
    ibpf kb_c
    ibpf kb_d
    movi r6, 12
    loop lp0, r6, settle, settle
    nop
    nop
settle:
    nop

; kb_k lands in the cycle in which kb_x is accepted and removes kb_c, so kb_a
; stays and its start_l issues at once
    ibpf kb_k
    nop
    nop
    ibpf kb_x
    start_l kb_a
    wait
    start_l kb_c
    wait
    start_l kb_b
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v4
    vst.w [va0+192], v5
    halt

.org 0x100
.kernel kb_a
    valu.add.w v2, v2, v1
.endkernel

.org 0x110
.kernel kb_b
    valu.add.w v3, v3, v1
.endkernel

.org 0x120
.kernel kb_c
    valu.add.w v4, v4, v1
.endkernel

.org 0x130
.kernel kb_d
    nop
.endkernel

.org 0x140
.kernel kb_k
    nop
.endkernel

; kb_x shares its I-Buff entry with kb_c only
.org 0x1a0
.kernel kb_x
    valu.add.w v5, v5, v1
.endkernel

.check 0x40800 256
