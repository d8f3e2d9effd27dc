; -----------------------------------------------------------------------------
; cnt_ctrl_same_cycle.s : a csrw and an APB write of the counter window in one
; cycle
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

    movi r1, 0 || movi r2, 3
    movi r3, 0x55
    nop
    nop
    nop

; the csrw stops the counters and the APB CLEAR of its commit cycle is lost
    csrw CNT_CTRL, r1
    csrr r10, CNT_CYCLE_LO
    csrr r11, CNT_ISSUE_SU
    csrr r12, CNT_CYCLE_LO
    csrr r13, CNT_ISSUE_SU
    csrr r14, CNT_CYCLE_LO
    csrr r15, CNT_ISSUE_SU
    csrr r16, CNT_CTRL
    csrr r17, CNT_CYCLE_LO
    nop

; the csrw clears and starts, and the APB stop of its commit cycle is lost
    csrw CNT_CTRL, r2
    csrr r18, CNT_CYCLE_LO
    csrr r19, CNT_ISSUE_SU
    csrr r20, CNT_CYCLE_LO
    csrr r21, CNT_ISSUE_SU
    csrr r22, CNT_CYCLE_LO
    csrr r23, CNT_ISSUE_SU
    csrr r24, CNT_CTRL
    csrr r25, CNT_CYCLE_LO
    nop

; a csrw of another word does not stop the APB CLEAR
    csrw CNT_ISSUE_SU, r3
    csrr r26, CNT_CYCLE_LO
    csrr r27, CNT_HOLD_DEBUG
    csrr r28, CNT_CYCLE_LO
    csrr r29, CNT_ISSUE_SEQ
    csrr r30, CNT_CYCLE_LO
    csrr r31, CNT_ISSUE_SU
    csrr r32, CNT_CTRL
    halt

.stim 12 apb 900 3
.stim 22 apb 900 0
.stim 32 apb 900 3
