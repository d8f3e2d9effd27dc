; -----------------------------------------------------------------------------
; dbg_step_precise.s : steps whose packet takes a precise trap
; -----------------------------------------------------------------------------

; HALT stops the core ahead of a misaligned load. A step with TRAP_HALT clear
; issues the load, and the core halts at the handler's first packet without
; issuing it. RUN returns through the handler. A second step, with TRAP_HALT
; set, onto another misaligned load halts with the trap, and RUN with
; TRAP_HALT clear then takes it through the handler.
.apb 0x004 0
.stim 10 apb 004 00000002
.stim 22 apbr 014
.stim 24 apb 004 00000004
.stim 40 apbr 014
.stim 42 apbr 070
.stim 44 apbr 008
.stim 46 apb 004 00000001
.stim 70 apb 004 00000002
.stim 82 apbr 014
.stim 84 apb 004 0000000c
.stim 100 apbr 014
.stim 102 apbr 070
.stim 104 apbr 008
.stim 106 apbr 00c
.stim 108 apb 004 00000001

    movi r60, 0 || movi r1, handler
    csrw TVEC, r1 || movi r2, 0x100
    movi r3, 0
    nop
    nop
    nop
    nop
    nop
    ldw r10, [r2+2]
    addi r3, r3, 1
    movi r9, 4
    loop lp0, r9, body, body_end
    nop
body:
    addi r3, r3, 2
body_end:
    nop
    ldh r11, [r2+1]
    addi r3, r3, 4
    stw r3, [r2+0]
    stw r60, [r2+4]
    halt

handler:
    csrr r61, EPC || addi r60, r60, 1
    addi r61, r61, 1
    csrw EPC, r61
    nop
    nop
    nop
    nop
    rti

.data 0x10100
.word 0, 0
.check 0x10100 8
