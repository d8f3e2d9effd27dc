; -----------------------------------------------------------------------------
; cnt_hold_wait.s : wait held by vector operations in tight mode and by a
; running kernel in loose mode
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

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    nop
    nop
    nop

; tight mode, held until 6 cycles after the vector packet
    valu.add.w v2, v1, v1
    wait
    csrr r10, CNT_HOLD_WAIT
    valu.add.w v3, v1, v1
    nop
    nop
    wait
    csrr r11, CNT_HOLD_WAIT

; loose mode, held until the kernel's last packet has issued
    ibpf kb_long
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    start_l kb_long
    wait
    csrr r12, CNT_HOLD_WAIT
    csrr r13, CNT_ISSUE_SEQ
    csrr r14, CNT_ISSUE_SU
    vst.w [va0+0], v4
    vst.w [va0+64], v5
    halt

.org 0x100
.kernel kb_long
    loop lp0, 5, body, body_end
body:
    valu.add.w v4, v1, v1
    nop
    nop
body_end:
    valu.add.w v5, v1, v1
.endkernel

.check 0x40800 128
