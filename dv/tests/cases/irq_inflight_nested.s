; -----------------------------------------------------------------------------
; irq_inflight_nested.s : a nesting handler clears IE as line 0 rises
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 0x0400 || movi r2, 7
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r30, 0
    csrw STATUS, r3 || movi r31, 0
    movi r32, 0 || movi r33, 0
    movi r4, 0 || movi r5, 80
    loop lp0, r5, spin, spin
    nop
    nop
spin:
    addi r4, r4, 1

    csrr r6, STATUS
    nop
    stw r4, [r0+0x100]
    stw r6, [r0+0x104]
    stw r30, [r0+0x108]
    stw r31, [r0+0x10c]
    stw r32, [r0+0x110]
    stw r33, [r0+0x114]
    halt

; lines 0 and 2 count and return
.org 0x400
    addi r30, r30, 1
    rti
.org 0x404
    br line1
.org 0x408
    addi r31, r31, 1
    rti

; line 1 saves its state, sets IE, clears it in cycle 51 and restores the state,
; EPC last in cycle 58
line1:
    csrr r10, EPC || addi r32, r32, 1
    csrr r11, ESTATUS
    csrr r12, ESEQ
    csrw STATUS, r3
    addi r33, r33, 1
    addi r33, r33, 1
    addi r33, r33, 1
    addi r33, r33, 1
    addi r33, r33, 1
    addi r33, r33, 1
    addi r33, r33, 1
    addi r33, r33, 1
    csrw STATUS, r0
    nop
    nop
    nop
    nop
    csrw ESEQ, r12
    csrw ESTATUS, r11
    csrw EPC, r10
    nop
    nop
    nop
    rti

.check 0x10100 24

; Line 0 rises with the clear and line 2 three cycles after the restore of EPC.
; Line 2 rises again in 79, the same distance from the restore that a line 0
; taken inside the handler would have delayed to cycle 76.
.stim 30 irq 1 1
.stim 31 irq 1 0
.stim 51 irq 0 1
.stim 52 irq 0 0
.stim 61 irq 2 1
.stim 62 irq 2 0
.stim 79 irq 2 1
.stim 80 irq 2 0
