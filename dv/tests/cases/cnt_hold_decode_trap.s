; -----------------------------------------------------------------------------
; cnt_hold_decode_trap.s : no hold counted in a cycle with a decode trap
; -----------------------------------------------------------------------------

.apb 0x004 0

.equ CNT_HOLD_WAIT 0x306
.equ CNT_HOLD_START 0x307
.equ CNT_HOLD_PUSH 0x308
.equ CNT_HOLD_POP 0x30A

    movi r1, handler || movi r2, 0x0101
    csrw TVEC, r1 || movi r3, 0x1000
    vmov.w v1, r2 || movi r4, 0x1400
    vmov.w v2, r2 || movi r41, 0x100
    csrw VA_ADDR0, r3 || movi r60, 0
    csrw VA_ADDR1, r4 || movi r5, 7
    nop
    nop
    nop

; kernel decode traps while the SU is held on wait
    start_l kb_reserved
    wait
    start_l kb_half
    wait
    start_l kb_scalar
    wait
    start_l kb_mmrf
    wait
    start_l kb_acc
    wait

; the same traps while the SU issues
    start_l kb_reserved
    addi r20, r60, 1
    addi r21, r60, 2
    addi r22, r60, 3
    addi r23, r60, 4
    addi r24, r60, 5
    addi r25, r60, 6
    wait
    start_l kb_half
    addi r20, r60, 1
    addi r21, r60, 2
    addi r22, r60, 3
    addi r23, r60, 4
    wait
    start_l kb_scalar
    addi r20, r60, 1
    addi r21, r60, 2
    addi r22, r60, 3
    addi r23, r60, 4
    addi r24, r60, 5
    addi r25, r60, 6
    addi r26, r60, 7
    wait
    start_l kb_mmrf
    addi r20, r60, 1
    addi r21, r60, 2
    addi r22, r60, 3
    addi r23, r60, 4
    wait
    start_l kb_acc
    addi r20, r60, 1
    addi r21, r60, 2
    addi r22, r60, 3
    addi r23, r60, 4
    addi r24, r60, 5
    wait

; a start_l held behind a kernel that traps
    start_l kb_reserved
    start_l kb_plain
    wait

; an SU decode trap beside a kernel held on an empty pop
    movi r1, skip_handler
    csrw TVEC, r1
    start_l kb_pop
    addi r20, r60, 1
    addi r21, r60, 2
    addi r22, r60, 3
    valu.add.w v9, v1, v1
    addi r21, r60, 2
    wait

; a push held on the full queue behind a kernel that traps
    movi r1, drain_handler
    csrw TVEC, r1
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    bpush r5
    start_l kb_half
    bpush r5
    wait

    stw r60, [r0+0x1fc]
    halt

; record the counters, CAUSE and EPC, and return
.org 0x200
handler:
    csrr r10, CNT_HOLD_WAIT || addi r60, r60, 1
    csrr r11, CNT_HOLD_START
    csrr r12, CNT_HOLD_PUSH
    csrr r13, CNT_HOLD_POP
    csrr r14, CAUSE
    csrr r15, EPC
    stw r10, [r41+0]
    stw r11, [r41+4]
    stw r12, [r41+8]
    stw r13, [r41+12]
    stw r14, [r41+16]
    stw r15, [r41+20]
    addi r41, r41, 32
    rti

; the same, then return past the faulting SU packet
.org 0x240
skip_handler:
    csrr r10, CNT_HOLD_WAIT || addi r60, r60, 1
    csrr r11, CNT_HOLD_START
    csrr r12, CNT_HOLD_PUSH
    csrr r13, CNT_HOLD_POP
    csrr r14, CAUSE
    csrr r15, EPC
    stw r10, [r41+0]
    stw r11, [r41+4]
    stw r12, [r41+8]
    stw r13, [r41+12]
    stw r14, [r41+16]
    stw r15, [r41+20] || addi r15, r15, 1
    csrw EPC, r15 || addi r41, r41, 32
    nop
    nop
    nop
    rti

; the same, then empty the queue so that the held push can issue
.org 0x280
drain_handler:
    csrr r10, CNT_HOLD_WAIT || addi r60, r60, 1
    csrr r11, CNT_HOLD_START
    csrr r12, CNT_HOLD_PUSH
    csrr r13, CNT_HOLD_POP
    csrr r14, CAUSE
    csrr r15, EPC
    stw r10, [r41+0]
    stw r11, [r41+4]
    stw r12, [r41+8]
    stw r13, [r41+12]
    loop lp0, 16, drain, drain
    stw r14, [r41+16]
    stw r15, [r41+20]
drain:
    csrr r30, BCQ_DATA
    addi r41, r41, 32
    rti

; reserved opcode in V0
.org 0x600
.kernel kb_reserved
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    raw.v0 0x94000000
    valu.add.w v6, v1, v1
.endkernel

; both VL slots in VMEM half 0
.org 0x640
.kernel kb_half
    valu.add.w v3, v1, v1
    vld.w v5, [va0+0] || vld.w v6, [va1+0]
    valu.add.w v4, v1, v1
.endkernel

; a scalar slot
.org 0x680
.kernel kb_scalar
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v6, v1, v1
    valu.add.w v7, v1, v1 || addi r20, r60, 1
    valu.add.w v8, v1, v1
.endkernel

; two MMRF writes
.org 0x6c0
.kernel kb_mmrf
    valu.add.w v3, v1, v1
    mrow.wr m0.r0, v1 || mrow.wr m0.r1, v2
    valu.add.w v4, v1, v1
.endkernel

; two writes of one accumulator
.org 0x700
.kernel kb_acc
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    vcmac.zero acc0, v1, v1 || vcmac acc0, v2, v2
    valu.add.w v5, v1, v1
.endkernel

.org 0x740
.kernel kb_plain
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
.endkernel

; pop of the empty queue
.org 0x780
.kernel kb_pop
    valu.add.w v3, v1, bcq
    valu.add.w v4, v1, v1
.endkernel

.check 0x10100 512
