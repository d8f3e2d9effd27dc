; -----------------------------------------------------------------------------
; irq_holds.s : interrupts during a wait hold, a start_l hold and an empty pop
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0200
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || vmov.w v1, r3
    csrw STATUS, r3 || movi r40, 0
    movi r7, 0 || movi r8, 0x0800
    csrw VA_ADDR0, r8
    movi r5, 0x0055 || movi r41, 0x0100
    ibpf kb_long
    ibpf kb_short
    ibpf kb_pop
    nop
    nop
    nop
    nop
    nop
    nop

; SU held on wait while the kernel runs
    start_l kb_long
    wait

; SU held on start_l while the first kernel runs
    start_l kb_long
    start_l kb_short
    wait

; sequencer held on an empty pop while the SU counts
    start_l kb_pop
    movi r6, 16
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    addi r7, r7, 1
    bpush r5
    nop
    nop
    nop
    nop
    wait
    vst.w [va0+0], v6
    stw r40, [r0+0x180]
    halt

.org 0x100
.kernel kb_long
    loop lp0, 8, body, body_end
body:
    valu.add.w v10, v1, v1
    valu.add.w v11, v1, v1
    valu.add.w v12, v1, v1
body_end:
    valu.add.w v13, v1, v1
.endkernel

.kernel kb_short
    valu.add.w v14, v1, v1
.endkernel

.kernel kb_pop
    valu.add.w v6, v1, bcq
    nop
.endkernel

; line 9 records EPC and ESEQ
.org 0x424
    csrr r10, EPC || addi r40, r40, 1
    csrr r11, ESEQ
    stw r10, [r41+0]
    stw r11, [r41+4] || addi r41, r41, 8
    rti

.check 0x10100 32
.check 0x10180 8

; the three states start in cycles 19, 72 and 128 of the run
.stim 35 irq 9 1
.stim 36 irq 9 0
.stim 87 irq 9 1
.stim 88 irq 9 0
.stim 136 irq 9 1
.stim 137 irq 9 0

