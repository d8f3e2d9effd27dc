; -----------------------------------------------------------------------------
; couple_resident_alias.s : start_l waits out a landing copy of another kernel
; -----------------------------------------------------------------------------

    movi r1, 3 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vmov.w v2, r0 || vmov.w v3, r0
    vmov.w v4, r0 || vmov.w v5, r0
    nop

; kb_alias takes I-Buff entry 6 of kb_k. Its ibpf is accepted with the last
; read of kb_k and lands 3 cycles later, so kb_k is refused and start_l holds
; until a copy of its own has landed.
    ibpf kb_k
    nop
    nop
    ibpf kb_alias
    start_l kb_k
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v4
    vst.w [va0+192], v5
    halt

.org 0x106
.kernel kb_k
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
.endkernel

.org 0x186
.kernel kb_alias
    valu.sub.w v5, v5, v1
.endkernel

.check 0x40800 256
