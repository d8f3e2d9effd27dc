; -----------------------------------------------------------------------------
; cnt_refill_absent.s : rti into a kernel that the handler evicted holds the
; sequencer until the kernel is copied again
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

    movi r1, 0x0400 || movi r2, 0x0100
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r5, 0x0800
    csrw STATUS, r3 || vmov.w v1, r3
    csrw VA_ADDR0, r5 || vmov.w v2, r0
    vmov.w v3, r0 || vmov.w v4, r0
    vmov.w v5, r0
    start_l kb_main
    wait
    csrr r20, CNT_HOLD_REFILL
    csrr r21, CNT_ISSUE_SEQ
    csrr r22, CNT_HOLD_WAIT
    vst.w [va0+0], v2
    vst.w [va0+64], v5
    halt

.org 0x100
.kernel kb_main
    loop lp0, 10, body, body_end
body:
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
body_end:
    valu.add.w v5, v5, v1
.endkernel

; four other kernels take every entry of the resident table
.org 0x120
.kernel kb_1
    nop
.endkernel
.kernel kb_2
    nop
.endkernel
.kernel kb_3
    nop
.endkernel
.kernel kb_4
    nop
.endkernel

; line 8 prefetches them and gives them time to arrive
.org 0x420
    br handler

handler:
    ibpf kb_1
    ibpf kb_2
    ibpf kb_3
    ibpf kb_4
    movi r10, 12
    loop lp1, r10, spin, spin
    nop
    nop
spin:
    nop
    csrr r11, CNT_HOLD_REFILL
    rti

.stim 30 irq 8 1
.stim 31 irq 8 0

.check 0x40800 128
