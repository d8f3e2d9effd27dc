; -----------------------------------------------------------------------------
; cnt_hold_pop.s : empty pops hold the sequencer in loose mode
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

    movi r1, 0x0100 || movi r2, 0x0400
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    movi r3, 5 || movi r4, 7
    ibpf kb_pop
    nop
    nop
    nop
    nop
    nop
    nop
    start_l kb_pop

; the first pop waits for the first push, the second for a push 12 cycles later
    movi r6, 8
    bpush r3
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    csrr r10, CNT_HOLD_POP
    bpush r4
    wait
    csrr r11, CNT_HOLD_POP
    csrr r12, CNT_ISSUE_SEQ
    csrr r13, CNT_HOLD_WAIT
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    halt

.org 0x400
.kernel kb_pop
    valu.add.w v2, v1, bcq
    nop
    valu.sub.w v3, v1, bcq
.endkernel

.check 0x40400 128
