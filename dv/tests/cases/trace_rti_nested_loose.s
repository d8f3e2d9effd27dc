; -----------------------------------------------------------------------------
; trace_rti_nested_loose.s : nested entry over a handler's own running kernel
; -----------------------------------------------------------------------------

; Line 3 is taken in loose mode with the sequencer idle. Its handler starts
; kb_long, sets IE, and line 1 suspends kb_long after about 10 packets. The
; nested entry's ESTATUS.MODE decides whether line 1's rti resumes kb_long,
; and the handler's wait then holds until kb_long ends or completes at once.
;! trace expect interrupt_entries=2
;! trace expect returns_checked=2
    movi r1, 0x0400 || movi r2, 0x000a
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r41, 0x0100
    vmov.w v1, r3 || movi r6, 60
    movi r7, 0 || movi r40, 0
    ibpf kb_long
    csrw STATUS, r3
    vrel
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    addi r7, r7, 1
    wait
    csrr r8, STATUS
    stw r7, [r41+0]
    stw r8, [r41+4]
    stw r40, [r41+8]
    stw r11, [r41+12]
    stw r13, [r41+16]
    stw r20, [r41+20]
    stw r21, [r41+24]
    stw r0, [r41+28]
    halt

; line 1
.org 0x404
    csrr r20, ESTATUS || addi r40, r40, 16
    csrr r21, ESEQ
    nop
    rti

; line 3
.org 0x40c
    csrr r10, EPC || addi r40, r40, 1
    csrr r11, ESTATUS
    csrr r12, ESEQ
    br line3

line3:
    start_l kb_long
    csrw STATUS, r3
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
    nop
    nop
    wait
    csrw STATUS, r0
    nop
    nop
    nop
    csrr r13, STATUS
    csrw EPC, r10
    csrw ESTATUS, r11
    csrw ESEQ, r12
    nop
    nop
    nop
    rti

.org 0x100
.kernel kb_long
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
.endkernel

.stim 30 irq 3 1
.stim 31 irq 3 0
.stim 60 irq 1 1
.stim 61 irq 1 0

.check 0x10100 32
