; -----------------------------------------------------------------------------
; cnt_issue_trap.s : packets issued behind a precise trap still count as
; issued, in both streams
; -----------------------------------------------------------------------------

.apb 0x004 0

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

    movi r1, 0x200 || movi r2, 0x101
    csrw TVEC, r1 || movi r3, 1
    vmov.w v1, r3 || movi r5, 0x0800
    csrw VA_ADDR0, r5
    ibpf kb_long
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    start_l kb_long
    nop
    nop

; a misaligned load traps while the kernel runs, and the packets of both
; streams issued in the next four cycles are cancelled
    ldw r4, [r2+0]
    addi r6, r3, 1
    addi r7, r3, 2
    addi r8, r3, 3
    addi r9, r3, 4
    halt

.org 0x100
.kernel kb_long
    loop lp0, 8, body, body_end
body:
    valu.add.w v2, v1, v1
    nop
    nop
body_end:
    valu.add.w v3, v1, v1
.endkernel

.org 0x200
    csrr r10, CNT_ISSUE_SU
    csrr r11, CNT_ISSUE_SEQ
    csrr r12, CAUSE
    stw r10, [r0+0x100]
    stw r11, [r0+0x104]
    halt

.check 0x10100 8
