; -----------------------------------------------------------------------------
; cnt_late_trig.s : late trigger events, one at a time and several in one cycle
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
    ibpf kb_a
    ibpf kb_b
    vrel

; late at once, the time already past
    trig.arm q0, 2, kb_a
    movi r6, 6
    loop lp0, r6, spin_a, spin_a
    nop
    nop
spin_a:
    nop
    csrr r10, CNT_LATE_TRIG

; three due in one cycle: the lowest starts and the other two are late
    trig.arm q5, 60, kb_b
    trig.arm q2, 60, kb_a
    trig.arm q6, 60, kb_b
    csrr r11, CNT_LATE_TRIG
    movi r7, 50
    loop lp1, r7, spin_b, spin_b
    nop
    nop
spin_b:
    csrr r12, CNT_LATE_TRIG
    wait
    csrr r13, CNT_LATE_TRIG
    csrr r14, TRIG_LATE
    csrr r15, CNT_ISSUE_SEQ
    vst.w [va0+0], v2
    halt

.org 0x100
.kernel kb_a
    valu.add.w v2, v1, v1
.endkernel

.kernel kb_b
    valu.sub.w v2, v1, v1
.endkernel

.check 0x40800 64
