; -----------------------------------------------------------------------------
; couple_startl_absent.s : start_l of a kernel that is not resident
; -----------------------------------------------------------------------------

    movi r1, 0x0003 || movi r2, 0x0011
    movhi r1, 0x0007
    vmov.w v1, r1 || vmov.w v2, r2 || movi r3, 0x0400
    csrw VA_ADDR0, r3

; no prefetch before, so start_l queues one and holds at issue
    start_l kb_mix
    movi r4, 9
    wait
    vst.w [va0+0], v5
    halt

.org 200
.kernel kb_mix
    valu.add.w v3, v1, v2
    valu.xor.w v4, v1, v2
    nop
    nop
    nop
    valu.max.w v5, v3, v4
    nop
    nop
    nop
    valu.add.w v5, v5, v1
.endkernel

.check 0x40400 64
