; -----------------------------------------------------------------------------
; cnt_coupling_pop.s : hold counters around a COUPLING trap on an empty pop
; -----------------------------------------------------------------------------

.apb 0x004 0

.equ CNT_HOLD_WAIT 0x306
.equ CNT_HOLD_START 0x307
.equ CNT_HOLD_POP 0x30A

    movi r1, handler || movi r2, 0x0101
    csrw TVEC, r1 || movi r41, 0x100
    vmov.w v1, r2 || movi r60, 0
    ibpf kb_pop_first
    ibpf kb_pop_fifth
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop

; wait right behind start_l, pop in the first kernel packet
    start_l kb_pop_first
    wait

; pop in the fifth kernel packet
    start_l kb_pop_fifth
    wait

; wait 2 to 5 packets after start_l
    start_l kb_pop_first
    addi r20, r60, 1
    wait
    start_l kb_pop_first
    addi r20, r60, 1
    addi r21, r60, 2
    wait
    start_l kb_pop_first
    addi r20, r60, 1
    addi r21, r60, 2
    addi r22, r60, 3
    wait
    start_l kb_pop_first
    addi r20, r60, 1
    addi r21, r60, 2
    addi r22, r60, 3
    addi r23, r60, 4
    wait

; fifth packet pops, wait 5 packets after start_l
    start_l kb_pop_fifth
    addi r20, r60, 1
    addi r21, r60, 2
    addi r22, r60, 3
    addi r23, r60, 4
    wait

; start_l held behind the kernel, then the trap of the second kernel's pop
    start_l kb_pop_first
    start_l kb_pop_fifth
    wait

    stw r60, [r41+0]
    halt

; record the counters and return to the wait, which issues once the trap has
; ended the kernel
.org 0x200
handler:
    csrr r10, CNT_HOLD_WAIT || addi r60, r60, 1
    csrr r11, CNT_HOLD_START
    csrr r12, CNT_HOLD_POP
    csrr r13, CAUSE
    csrr r14, EPC
    stw r10, [r41+0]
    stw r11, [r41+4]
    stw r12, [r41+8]
    stw r13, [r41+12]
    stw r14, [r41+16]
    addi r41, r41, 32
    rti

.org 0x300
.kernel kb_pop_first
    valu.add.w v2, v1, bcq
    valu.add.w v3, v1, v1
.endkernel

.org 0x340
.kernel kb_pop_fifth
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v6, v1, v1
    valu.add.w v7, v1, bcq
    valu.add.w v8, v1, v1
.endkernel

.check 0x10100 512
