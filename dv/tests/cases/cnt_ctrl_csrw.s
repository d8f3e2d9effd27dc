; -----------------------------------------------------------------------------
; cnt_ctrl_csrw.s : RUN stop and start and CLEAR written by csrw, and writes of
; read-only and reserved words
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

    movi r1, 0 || movi r2, 1
    movi r3, 3 || movi r4, 2
    movi r5, 0x1234

; stop, then read twice while stopped
    csrw CNT_CTRL, r1
    nop
    nop
    nop
    csrr r10, CNT_CYCLE_LO
    csrr r11, CNT_ISSUE_SU
    csrr r12, CNT_CTRL
    csrr r13, CNT_CYCLE_LO
    csrr r14, CNT_ISSUE_SU

; start again
    csrw CNT_CTRL, r2
    csrr r15, CNT_CYCLE_LO
    csrr r16, CNT_ISSUE_SU
    csrr r17, CNT_CYCLE_LO
    csrr r18, CNT_ISSUE_SU
    csrr r19, CNT_HOLD_DEBUG
    csrr r20, CNT_CTRL
    csrr r21, CNT_CYCLE_LO

; clear with RUN set, read in each cycle around the commit
    csrw CNT_CTRL, r3
    csrr r22, CNT_CYCLE_LO
    csrr r23, CNT_ISSUE_SU
    csrr r24, CNT_CYCLE_LO
    csrr r25, CNT_ISSUE_SU
    csrr r26, CNT_CYCLE_LO
    csrr r27, CNT_HOLD_DEBUG
    csrr r28, CNT_CTRL

; clear and stop together
    csrw CNT_CTRL, r4
    nop
    nop
    nop
    csrr r29, CNT_CYCLE_LO
    csrr r30, CNT_ISSUE_SU
    csrr r31, CNT_CTRL

; read-only and reserved words ignore a csrw
    csrw CNT_CTRL, r2
    csrw CNT_ISSUE_SU, r5
    csrw CNT_CYCLE_LO, r5
    csrw CNT_RESERVED, r5
    csrw 0x30F, r5
    nop
    nop
    csrr r32, CNT_ISSUE_SU
    csrr r33, CNT_CYCLE_LO
    csrr r34, CNT_RESERVED
    csrr r35, 0x30F
    csrr r36, CNT_CTRL
    halt
