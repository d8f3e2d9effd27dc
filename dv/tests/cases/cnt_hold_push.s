; -----------------------------------------------------------------------------
; cnt_hold_push.s : pushes to a full queue hold the SU until a kernel pops
; -----------------------------------------------------------------------------

.equ CNT_CTRL 0x300
.equ CNT_RESERVED 0x301
.equ CNT_CYCLE_LO 0x302
.equ CNT_CYCLE_HI 0x303
.equ CNT_ISSUE_SU 0x304
.equ CNT_ISSUE_SEQ 0x305
.equ CNT_HOLD_WAIT 0x306
.equ CNT_HOLD_START 0x307
.equ CNT_HOLD_PUSH 0x308
.equ CNT_HOLD_DEBUG 0x309
.equ CNT_HOLD_POP 0x30A
.equ CNT_HOLD_REFILL 0x30B
.equ CNT_LATE_TRIG 0x30C
.equ CNT_DMA_BEATS 0x30D

    movi r1, 0x0100 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    movi r3, 3 || movi r4, 4
    ibpf kb_pop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    start_l kb_pop

; 24 words, two a packet, against a queue of 16
    bpush r3 || csrw BCQ_DATA, r4
    bpush r3 || csrw BCQ_DATA, r4
    bpush r3 || csrw BCQ_DATA, r4
    bpush r3 || csrw BCQ_DATA, r4
    bpush r3 || csrw BCQ_DATA, r4
    bpush r3 || csrw BCQ_DATA, r4
    bpush r3 || csrw BCQ_DATA, r4
    bpush r3 || csrw BCQ_DATA, r4
    bpush r4 || csrw BCQ_DATA, r3
    bpush r4 || csrw BCQ_DATA, r3
    bpush r4 || csrw BCQ_DATA, r3
    bpush r4 || csrw BCQ_DATA, r3
    csrr r10, CNT_HOLD_PUSH
    csrr r11, CNT_ISSUE_SEQ
    wait
    csrr r12, CNT_HOLD_PUSH
    csrr r13, CNT_HOLD_WAIT
    csrr r14, CNT_HOLD_POP
    vst.w [va0+0], v4
    vst.w [va0+64], v11
    halt

; the kernel pops only after a delay of about 30 cycles
.org 0x100
.kernel kb_pop
    loop lp0, 7, delay, delay_end
delay:
    valu.add.w v2, v1, v1
    nop
    nop
delay_end:
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, bcq || valu.add.w v5, v1, bcq
    valu.add.w v6, v1, bcq || valu.add.w v7, v1, bcq
    valu.add.w v8, v1, bcq || valu.add.w v9, v1, bcq
    valu.add.w v10, v1, bcq || valu.add.w v11, v1, bcq
    valu.add.w v4, v1, bcq || valu.add.w v5, v1, bcq
    valu.add.w v6, v1, bcq || valu.add.w v7, v1, bcq
    valu.add.w v8, v1, bcq || valu.add.w v9, v1, bcq
    valu.add.w v10, v1, bcq || valu.add.w v11, v1, bcq
    valu.add.w v4, v1, bcq || valu.add.w v5, v1, bcq
    valu.add.w v6, v1, bcq || valu.add.w v7, v1, bcq
    valu.add.w v8, v1, bcq || valu.add.w v9, v1, bcq
    valu.add.w v10, v1, bcq || valu.add.w v11, v1, bcq
.endkernel

.check 0x40800 128
