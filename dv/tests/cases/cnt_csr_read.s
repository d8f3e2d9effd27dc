; -----------------------------------------------------------------------------
; cnt_csr_read.s : csrr of every word of the counter window, before and after
; a kernel
; -----------------------------------------------------------------------------
;! background off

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

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2

; every word of the window, reserved words included
    csrr r10, CNT_CTRL
    csrr r11, CNT_RESERVED
    csrr r12, CNT_CYCLE_LO
    csrr r13, CNT_CYCLE_HI
    csrr r14, CNT_ISSUE_SU
    csrr r15, CNT_ISSUE_SEQ
    csrr r16, CNT_HOLD_WAIT
    csrr r17, CNT_HOLD_START
    csrr r18, CNT_HOLD_PUSH
    csrr r19, CNT_HOLD_DEBUG
    csrr r20, CNT_HOLD_POP
    csrr r21, CNT_HOLD_REFILL
    csrr r22, CNT_LATE_TRIG
    csrr r23, CNT_DMA_BEATS
    csrr r24, 0x30E
    csrr r25, 0x30F

; a kernel with a loop, and a wait held while it runs
    ibpf kb_add
    nop
    nop
    nop
    nop
    nop
    nop
    start_l kb_add
    wait

    csrr r30, CNT_CTRL
    csrr r31, CNT_CYCLE_LO
    csrr r32, CNT_CYCLE_HI
    csrr r33, CNT_ISSUE_SU
    csrr r34, CNT_ISSUE_SEQ
    csrr r35, CNT_HOLD_WAIT
    csrr r36, CNT_HOLD_START
    csrr r37, CNT_HOLD_PUSH
    csrr r38, CNT_HOLD_DEBUG
    csrr r39, CNT_HOLD_POP
    csrr r40, CNT_HOLD_REFILL
    csrr r41, CNT_LATE_TRIG
    csrr r42, CNT_DMA_BEATS
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    halt

.org 0x100
.kernel kb_add
    loop lp0, 6, body, body_end
body:
    valu.add.w v2, v1, v1
    nop
    nop
body_end:
    valu.add.w v3, v1, v1
.endkernel

.check 0x40800 128
