; -----------------------------------------------------------------------------
; trap_precise_startl.s : start_l cancelled by a precise trap
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r4, trap_handler || movi r42, 0x0102
    csrw TVEC, r4 || movi r41, 0x0100
    ibpf kb_short || movi r1, 1
    vmov.w v1, r1 || movi r40, 0
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop

; start_l beside the misaligned load in tight mode
    movi r60, after_beside
    nop
    nop
    start_l kb_short || ldw r50, [r42+0]
    nop

after_beside:
    csrr r10, STATUS || addi r40, r40, 1

; start_l one packet after the load
    movi r60, after_next
    nop
    nop
    ldw r51, [r42+0]
    start_l kb_short
    nop

after_next:
    csrr r11, STATUS || addi r40, r40, 1

; start_l two packets after the load
    movi r60, after_second
    nop
    nop
    ldw r53, [r42+0]
    nop
    start_l kb_short
    nop

after_second:
    csrr r13, STATUS || addi r40, r40, 1

; start_l beside the load in loose mode with the sequencer idle
    vrel || movi r60, after_loose
    nop
    nop
    start_l kb_short || ldw r52, [r42+0]
    nop

after_loose:
    wait
    csrr r12, STATUS || stw r10, [r41+0x40]
    stw r11, [r41+0x44]
    stw r12, [r41+0x48]
    stw r40, [r41+0x4c]
    stw r13, [r41+0x50]
    halt

.org 0x100
.kernel kb_short
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
.endkernel

trap_handler:
    csrr r30, ESTATUS || addi r40, r40, 16
    csrr r31, STATUS || stw r30, [r41+0]
    csrr r32, CAUSE || stw r31, [r41+4]
    csrw EPC, r60 || stw r32, [r41+8]
    addi r41, r41, 16
    nop
    nop
    rti

.check 0x10100 0x58
