; -----------------------------------------------------------------------------
; couple_trap_deadlock_wait.s : wait behind a kernel held on an empty pop
; -----------------------------------------------------------------------------

    movi r1, 0x0101 || movi r2, 0x0600
    vmov.w v1, r1 || movi r3, 7
    csrw VA_ADDR2, r2
    bpush r3
    start_l kb_two
    addi r4, r3, 1
    wait
    halt

.org 0x500
.kernel kb_two
    valu.add.w v2, v1, bcq
    nop
    bpop va2
    valu.add.w v3, v1, v1
.endkernel
