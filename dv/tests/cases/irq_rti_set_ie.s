; -----------------------------------------------------------------------------
; irq_rti_set_ie.s : rti returns to a csrw that sets IE, line 1 pending
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 2
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, trap_handler
    csrw TVEC, r4 || movi r5, 0x0101
    vmov.w v1, r5 || movi r40, 0
    movi r41, 0x0100 || movi r9, 0

; IE is clear, and EPC of the kernel decode trap names the csrw
    start_l kb_bad
    nop
    nop
    nop
    nop
    csrw STATUS, r3
    addi r9, r9, 1
    addi r9, r9, 1
    addi r9, r9, 1
    wait
    csrr r5, STATUS
    stw r5, [r41+0]
    stw r9, [r41+4]
    stw r40, [r41+8]
    halt

.org 0x404
    br line1

line1:
    csrr r20, EPC || addi r40, r40, 16
    csrr r21, ESTATUS || stw r20, [r41+12]
    csrr r22, STATUS || stw r21, [r41+16]
    stw r22, [r41+20]
    stw r9, [r41+24]
    rti

trap_handler:
    csrr r30, EPC || addi r40, r40, 1
    csrr r31, ESTATUS || stw r30, [r41+28]
    stw r31, [r41+32]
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

.stim 6 irq 1 1
.stim 7 irq 1 0
