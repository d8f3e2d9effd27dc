; Decode traps of kernel packets taken by a handler: vmov.s in a kernel, two
; accesses to one VMEM half, two MMRF writes and two writes of one
; accumulator. Each trap ends its kernel, and rti returns to the held wait.

.apb 0x004 0

    movi r60, 0 || movi r1, handler
    csrw TVEC, r1 || movi r2, 0x0101
    vmov.w v1, r2 || movi r3, 0x1000
    vmov.w v2, r2 || movi r4, 0x1400
    csrw VA_ADDR0, r3 || movi r5, 0x100
    csrw VA_ADDR1, r4
    nop
    nop
    nop

    start_l kb_move
    wait
    start_l kb_half
    wait
    start_l kb_mmrf
    wait
    start_l kb_acc
    wait
    stw r60, [r5+0]
    stw r50, [r5+4]
    halt

; count the trap and return to the wait
handler:
    csrr r50, CAUSE || addi r60, r60, 1
    nop
    nop
    nop
    rti

.org 0x600
.kernel kb_move
    valu.add.w v3, v1, v1
    vmov.s r20, v1, 0
    valu.add.w v4, v1, v1
.endkernel

.org 0x640
.kernel kb_half
    valu.add.w v3, v1, v1
    vld.w v5, [va0+0] || vld.w v6, [va1+0]
    valu.add.w v4, v1, v1
.endkernel

.org 0x680
.kernel kb_mmrf
    valu.add.w v3, v1, v1
    mrow.wr m0.r0, v1 || mrow.wr m0.r1, v2
    valu.add.w v4, v1, v1
.endkernel

.org 0x6c0
.kernel kb_acc
    valu.add.w v3, v1, v1
    vcmac.zero acc0, v1, v1 || vcmac acc0, v2, v2
    valu.add.w v4, v1, v1
.endkernel

.data 0x10100
.word 0, 0
.check 0x10100 8
