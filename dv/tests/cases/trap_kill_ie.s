; -----------------------------------------------------------------------------
; trap_kill_ie.s : a precise trap cancels the sets of IE issued behind it
; -----------------------------------------------------------------------------

; Line 2 is pending with IE clear. The packet two cycles behind a misaligned
; load sets IE, and the trap cancels it, so the line must wait for the trap
; handler's return and the set that follows it.

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 0x0004
    csrw IVEC, r1 || movi r3, 1
    movi r4, trap_handler || movi r43, 0x0100
    csrw TVEC, r4 || movi r60, 0
    csrw IRQ_ENABLE, r2 || movi r61, 0
    movi r10, 0x102 || movi r62, 0
    nop
    nop
    nop
    nop
    nop
    nop
    ldw r5, [r10+0]
    nop
    csrw STATUS, r3
    nop
    nop
    nop
    nop
    nop
    nop
    stw r60, [r43+0]
    stw r61, [r43+4]
    stw r62, [r43+8]
    halt

; count the trap entries, record STATUS, and skip the misaligned load
trap_handler:
    csrr r20, STATUS || addi r60, r60, 1
    csrr r22, EPC || stw r20, [r43+12]
    addi r22, r22, 1
    nop
    nop
    nop
    csrw EPC, r22
    nop
    nop
    nop
    nop
    rti

; line 2: count the entries and record the STATUS that the entry saved
.org 0x408
    csrr r21, ESTATUS || addi r61, r61, 1
    csrr r23, STATUS || stw r21, [r43+16]
    stw r23, [r43+20]
    movi r62, 0x55
    nop
    nop
    nop
    rti

.stim 3 irq 2 1
.stim 4 irq 2 0

.data 0x10100
.word 0, 0, 0, 0, 0, 0, 0, 0
.check 0x10100 32
