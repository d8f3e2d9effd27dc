; -----------------------------------------------------------------------------
; cnt_ctrl_apb.s : RUN stop and start and CLEAR written through APB while the
; program reads the counters in every cycle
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

    csrr r10, CNT_CYCLE_LO
    csrr r11, CNT_ISSUE_SU
    csrr r12, CNT_CYCLE_LO
    csrr r13, CNT_ISSUE_SU
    csrr r14, CNT_CYCLE_LO
    csrr r15, CNT_ISSUE_SU
    csrr r16, CNT_CYCLE_LO
    csrr r17, CNT_ISSUE_SU
    csrr r10, CNT_CYCLE_LO
    csrr r11, CNT_ISSUE_SU
    csrr r12, CNT_CYCLE_LO
    csrr r13, CNT_ISSUE_SU
    csrr r14, CNT_CYCLE_LO
    csrr r15, CNT_ISSUE_SU
    csrr r16, CNT_CYCLE_LO
    csrr r17, CNT_ISSUE_SU
    csrr r10, CNT_CYCLE_LO
    csrr r11, CNT_ISSUE_SU
    csrr r12, CNT_CYCLE_LO
    csrr r13, CNT_ISSUE_SU
    csrr r14, CNT_CYCLE_LO
    csrr r15, CNT_ISSUE_SU
    csrr r16, CNT_CYCLE_LO
    csrr r17, CNT_ISSUE_SU
    csrr r10, CNT_CYCLE_LO
    csrr r11, CNT_ISSUE_SU
    csrr r12, CNT_CYCLE_LO
    csrr r13, CNT_ISSUE_SU
    csrr r14, CNT_CYCLE_LO
    csrr r15, CNT_ISSUE_SU
    csrr r16, CNT_CYCLE_LO
    csrr r17, CNT_ISSUE_SU
    csrr r10, CNT_CYCLE_LO
    csrr r11, CNT_ISSUE_SU
    csrr r12, CNT_CYCLE_LO
    csrr r13, CNT_ISSUE_SU
    csrr r14, CNT_CYCLE_LO
    csrr r15, CNT_ISSUE_SU
    csrr r16, CNT_CYCLE_LO
    csrr r17, CNT_ISSUE_SU
    csrr r10, CNT_CYCLE_LO
    csrr r11, CNT_ISSUE_SU
    csrr r12, CNT_CYCLE_LO
    csrr r13, CNT_ISSUE_SU
    csrr r14, CNT_CYCLE_LO
    csrr r15, CNT_ISSUE_SU
    csrr r16, CNT_CYCLE_LO
    csrr r17, CNT_ISSUE_SU
    csrr r20, CNT_CTRL
    csrr r21, CNT_HOLD_DEBUG
    halt

.stim 12 apb 900 0
.stim 20 apb 900 1
.stim 28 apb 900 3
.stim 36 apb 900 2
.stim 44 apb 900 1
