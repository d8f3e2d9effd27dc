; -----------------------------------------------------------------------------
; cnt_hold_debug.s : halted cycles of a debug halt and its resume, and the
; counters read across it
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

    movi r6, 40
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    csrr r10, CNT_HOLD_DEBUG
    csrr r11, CNT_HOLD_DEBUG
    csrr r12, CNT_CYCLE_LO
    csrr r13, CNT_ISSUE_SU
    halt

; HALT in cycle 20, RUN with TRAP_HALT kept in cycle 50
.stim 20 apb 004 a
.stim 50 apb 004 9
