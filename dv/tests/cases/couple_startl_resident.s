; -----------------------------------------------------------------------------
; couple_startl_resident.s : first kernel packet 2 cycles after start_l
; -----------------------------------------------------------------------------

    movi r1, 0x1234 || movi r2, 0x0101
    vmov.w v1, r1 || vmov.w v2, r2 || movi r3, 0x0400
    csrw VA_ADDR0, r3 || movi r4, 3
    ibpf kb_add

; first run holds until the prefetch completes
    start_l kb_add
    addi r5, r4, 1
    wait

; second run finds the kernel resident
    start_l kb_add
    addi r6, r5, 1 || addi r7, r4, 2
    addi r8, r6, 1
    wait
    vst.w [va0+0], v3
    vst.w [va0+64], v4
    stw r8, [r0+0x40]
    halt

.kernel kb_add
    valu.add.w v3, v1, v2
    valu.sub.w v4, v1, v2
    nop
    nop
    nop
    valu.add.w v3, v3, v4
.endkernel

.check 0x10040 8
.check 0x40400 128
