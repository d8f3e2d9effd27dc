; -----------------------------------------------------------------------------
; cnt_hold_start.s : start_l held by a busy sequencer and by a kernel that is
; not resident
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

; the kernel is absent, so start_l holds while it is copied
    start_l kb_first
    csrr r10, CNT_HOLD_START

; the sequencer still runs the first kernel
    start_l kb_second
    csrr r11, CNT_HOLD_START
    wait
    csrr r12, CNT_HOLD_START
    csrr r13, CNT_ISSUE_SEQ
    csrr r14, CNT_HOLD_WAIT
    vst.w [va0+0], v2
    vst.w [va0+64], v4
    halt

.org 0x100
.kernel kb_first
    loop lp0, 4, body, body_end
body:
    valu.add.w v2, v1, v1
    nop
    nop
body_end:
    valu.add.w v3, v1, v1
.endkernel

.org 0x140
.kernel kb_second
    valu.add.w v4, v1, v1
    nop
.endkernel

.check 0x40800 128
