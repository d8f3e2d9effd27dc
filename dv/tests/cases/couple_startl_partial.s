; -----------------------------------------------------------------------------
; couple_startl_partial.s : start_l of a kernel whose first half is resident
; -----------------------------------------------------------------------------

    movi r1, 0x0102 || movi r2, 0x0304
    vmov.h v1, r1 || vmov.h v2, r2 || movi r3, 0x0400
    csrw VA_ADDR0, r3

; the first five packets arrive as a kernel of their own
    ibpf kb_long, 5
    start_l kb_long, 5
    wait

; the whole kernel is not in the table, so start_l holds again
    start_l kb_long
    wait
    vst.w [va0+0], v6
    halt

.org 300
.kernel kb_long
    valu.add.h v3, v1, v2
    valu.sub.h v4, v1, v2
    nop
    nop
    nop
    valu.adds.h v5, v3, v4
    nop
    nop
    nop
    valu.add.h v6, v5, v3
.endkernel

.check 0x40400 64
