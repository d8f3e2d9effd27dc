; -----------------------------------------------------------------------------
; trap_inflight_ie_halt.s : IE set beside a kernel decode trap that halts
; -----------------------------------------------------------------------------

; TRAP_HALT keeps its reset value, and RUN restarts the core after the trap

    movi r1, 0x0400 || movi r2, 4
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r5, 0x0101
    vmov.w v1, r5 || movi r40, 0
    movi r41, 0x0100

; line 2 is pending, and the SU sets IE beside the ILLEGAL kernel packet
    start_l kb_bad
    nop
    nop
    nop
    csrw STATUS, r3

; RUN resumes here, with IE clear
    csrr r10, STATUS
    csrr r11, ESTATUS || stw r10, [r41+0]
    csrr r12, EPC || stw r11, [r41+4]
    csrr r13, CAUSE || stw r12, [r41+8]
    csrr r14, IRQ_PENDING || stw r13, [r41+12]
    stw r14, [r41+16]
    stw r40, [r41+20]

; line 2 is taken only here
    csrw STATUS, r3
    nop
    nop
    nop
    nop
    nop
    stw r40, [r41+24]
    halt

.org 0x408
    csrr r20, EPC || addi r40, r40, 1
    csrr r21, ESTATUS || stw r20, [r41+28]
    csrr r22, STATUS || stw r21, [r41+32]
    stw r22, [r41+36]
    rti

; packet 2 issues beside the SU's packet 4 after start_l
.org 0x600
.kernel kb_bad
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    vmov.s r20, v1, 0
    valu.add.w v5, v1, v1
.endkernel

.check 0x10100 40

.stim 6 irq 2 1
.stim 7 irq 2 0
.stim 30 apb 004 00000009
