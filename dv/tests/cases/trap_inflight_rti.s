; -----------------------------------------------------------------------------
; trap_inflight_rti.s : a handler's rti beside a kernel decode trap
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 0x0028
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, trap_handler
    csrw TVEC, r4 || movi r5, 0x0101
    vmov.w v1, r5 || movi r40, 0
    movi r41, 0x0100 || movi r6, 60
    csrw STATUS, r3 || movi r7, 0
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
    halt

; line 3 starts kb_bad, whose packet 2 is ILLEGAL and issues beside the rti
.org 0x40c
    br line3
.org 0x414
    br line5

line3:
    csrr r10, EPC || addi r40, r40, 1
    csrr r11, ESTATUS
    csrr r12, ESEQ || stw r10, [r41+16]
    stw r11, [r41+20]
    stw r12, [r41+24]
    start_l kb_bad
    nop
    nop
    nop
    rti

; line 5 is pending from the start of line 3's handler
line5:
    csrr r20, EPC || addi r40, r40, 16
    csrr r21, ESTATUS
    csrr r22, STATUS || stw r20, [r41+32]
    stw r21, [r41+36]
    stw r22, [r41+40]
    rti

trap_handler:
    csrr r30, EPC || addi r40, r40, 256
    csrr r31, ESTATUS
    csrr r32, STATUS || stw r30, [r41+48]
    csrr r33, CAUSE || stw r31, [r41+52]
    csrr r34, ESEQ || stw r32, [r41+56]
    stw r33, [r41+60]
    stw r34, [r41+64]
    rti

.org 0x600
.kernel kb_bad
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    vmov.s r20, v1, 0
    valu.add.w v5, v1, v1
.endkernel

.check 0x10100 72

.stim 30 irq 3 1
.stim 31 irq 3 0
.stim 38 irq 5 1
.stim 39 irq 5 0
