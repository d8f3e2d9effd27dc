; -----------------------------------------------------------------------------
; couple_bcq_tight.s : pushes, queue pops, bpop and the queue CSRs in tight mode
; -----------------------------------------------------------------------------

    movi r1, 0x0100 || movi r2, 0x0203
    movi r3, 0x0400 || movi r4, 0x0440
    movhi r3, 0x0002 || movi r5, 0x0010
    vmov.w v1, r5 || bpush r1
    bpush r2
    bpush r3
    bpush r4
    csrw BCQ_DATA, r5

; a pop issues 4 cycles after its push at the earliest
    nop
    nop
    csrr r6, BCQ_COUNT
    valu.add.w v2, v1, bcq || valu.add.h v3, v1, bcq || csrr r7, BCQ_COUNT
    bpop va3
    csrr r8, BCQ_COUNT
    bpop va4 || bpush r5
    csrr r9, BCQ_DATA
    nop
    nop
    csrr r10, BCQ_COUNT
    csrr r11, BCQ_DATA
    csrr r12, VA_ADDR3
    csrr r13, VA_ADDR4
    vst.w [va3+0], v2
    vst.w [va4+0], v3
    stw r6, [r0+0x100] || addi r14, r0, 0
    stw r7, [r0+0x104]
    stw r8, [r0+0x108]
    stw r9, [r0+0x10c]
    stw r10, [r0+0x110]
    stw r11, [r0+0x114]
    stw r12, [r0+0x118]
    stw r13, [r0+0x11c]
    halt

.check 0x10100 32
.check 0x40400 128
