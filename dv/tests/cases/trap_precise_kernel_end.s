; -----------------------------------------------------------------------------
; trap_precise_kernel_end.s : kernel end beside and after a precise trap
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r4, trap_handler || movi r42, 0x0102
    csrw TVEC, r4 || movi r41, 0x0100
    ibpf kb_four || movi r1, 1
    vmov.w v1, r1 || movi r40, 0
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop

; the last kernel packet issues beside the misaligned load
    movi r60, after_beside
    start_l kb_four
    nop
    nop
    nop
    nop
    ldw r50, [r42+0]
    nop
    nop

after_beside:
    wait
    csrr r10, STATUS || addi r40, r40, 1

; the last kernel packet issues one packet after the load
    movi r60, after_next
    start_l kb_four
    nop
    nop
    nop
    ldw r51, [r42+0]
    nop
    nop
    nop

after_next:
    wait
    csrr r11, STATUS || addi r40, r40, 1

; the last kernel packet issues two packets after the load
    movi r60, after_second
    start_l kb_four
    nop
    nop
    ldw r52, [r42+0]
    nop
    nop
    nop
    nop

after_second:
    wait
    csrr r12, STATUS || addi r40, r40, 1

; the kernel ends one packet before the load
    movi r60, after_before
    start_l kb_four
    nop
    nop
    nop
    nop
    nop
    ldw r53, [r42+0]
    nop

after_before:
    wait
    csrr r13, STATUS || addi r40, r40, 1
    stw r10, [r41+0x40]
    stw r11, [r41+0x44]
    stw r12, [r41+0x48]
    stw r13, [r41+0x4c]
    stw r40, [r41+0x50]
    halt

.org 0x100
.kernel kb_four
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

.check 0x10100 0xa0
