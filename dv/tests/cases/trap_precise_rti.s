; -----------------------------------------------------------------------------
; trap_precise_rti.s : rti and csrw of STATUS cancelled by a precise trap
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 3
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, trap_handler
    csrw TVEC, r4 || movi r5, 5
    movi r41, 0x0100 || movi r40, 0
    movi r61, 0x0100 || movi r62, 0x0180
    movi r42, 0x0102 || movi r43, 0x0104
    movi r44, 0 || movi r45, 0

; rti at top level with ESTATUS 0x5, beside a misaligned load
    movi r60, after_top
    csrw ESTATUS, r5
    csrw EPC, r60
    nop
    nop
    nop
    rti || ldw r50, [r42+0]
    nop

after_top:
    csrr r6, STATUS
    stw r6, [r41+0xc0]

; line 0 is raised by software with IE set, and its handler's rti traps
    csrw STATUS, r3
    csrw IRQ_SET, r3
    addi r44, r44, 1
    addi r44, r44, 1
    addi r44, r44, 1
    addi r44, r44, 1
    addi r44, r44, 1
    addi r44, r44, 1
    addi r44, r44, 1
    addi r44, r44, 1
    csrr r7, STATUS
    stw r7, [r41+0xc4]
    stw r44, [r41+0xc8]

; line 1 becomes pending as a clear of IE issues in a packet that traps
    movi r8, 2 || movi r60, after_clear
    csrw IRQ_SET, r8
    nop
    nop
    nop
    csrw STATUS, r0 || ldw r51, [r42+0]
    nop
    nop
    nop

after_clear:
    addi r45, r45, 1
    addi r45, r45, 1
    addi r45, r45, 1
    csrr r9, STATUS
    stw r9, [r41+0xcc]
    stw r45, [r41+0xd0]

; line 1 pends with IE clear, and the packet that sets IE traps
    csrw STATUS, r0 || movi r60, after_set
    nop
    nop
    nop
    csrw IRQ_SET, r8
    nop
    nop
    nop
    nop
    nop
    csrw STATUS, r3 || stw r8, [r42+0]
    nop
    nop
    nop

after_set:
    csrr r10, IRQ_PENDING || addi r45, r45, 16
    csrr r11, STATUS || stw r10, [r41+0xd4]
    stw r11, [r41+0xd8]
    csrw STATUS, r3
    addi r45, r45, 16
    addi r45, r45, 16
    addi r45, r45, 16
    addi r45, r45, 16
    addi r45, r45, 16
    csrr r12, STATUS
    stw r12, [r41+0xdc]
    stw r45, [r41+0xe0]
    stw r40, [r41+0xe4]
    halt

.org 0x400
    br line0
.org 0x404
    br line1

; the trap returns to line0_resume with HANDLER set and IE clear
line0:
    csrr r20, EPC || addi r40, r40, 16
    csrr r21, ESTATUS || movi r60, line0_resume
    csrr r22, STATUS || stw r21, [r62+0]
    stw r22, [r62+4]
    rti || stw r5, [r42+0]
    nop

line0_resume:
    csrr r23, STATUS || stw r20, [r62+8]
    csrw EPC, r20 || stw r23, [r62+12]
    csrw ESTATUS, r21 || addi r62, r62, 16
    nop
    nop
    nop
    rti || ldw r52, [r43+0]

line1:
    csrr r24, EPC || addi r40, r40, 256
    csrr r25, ESTATUS
    csrr r26, STATUS || stw r24, [r62+0]
    csrr r27, IRQ_PENDING || stw r25, [r62+4]
    stw r26, [r62+8]
    stw r27, [r62+12]
    addi r62, r62, 16
    rti

trap_handler:
    csrr r30, STATUS || addi r40, r40, 1
    csrr r31, ESTATUS || stw r30, [r61+0]
    csrr r32, EPC || stw r31, [r61+4]
    csrr r33, CAUSE || stw r32, [r61+8]
    csrr r34, TVAL || stw r33, [r61+12]
    csrr r35, IRQ_PENDING || stw r34, [r61+16]
    csrw EPC, r60 || stw r35, [r61+20]
    addi r61, r61, 32
    nop
    nop
    rti

.check 0x10100 0x100
