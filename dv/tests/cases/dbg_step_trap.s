; -----------------------------------------------------------------------------
; dbg_step_trap.s : a step that meets a decode trap issues the handler's first packet
; -----------------------------------------------------------------------------

; TRAP_HALT is clear in every CTRL write. HALT stops the core two packets
; ahead of the illegal one, two steps issue them, and the third step takes the
; trap and issues the handler's first packet.
.apb 0x004 0
.stim 10 apb 004 00000002
.stim 22 apbr 014
.stim 24 apb 004 00000004
.stim 38 apbr 014
.stim 40 apb 004 00000004
.stim 54 apbr 014
.stim 56 apb 004 00000004
.stim 74 apbr 014
.stim 76 apbr 070
.stim 78 apbr 00c
.stim 80 apbr 010
.stim 82 apbr 008
.stim 84 apb 004 00000001

    movi r60, 0 || movi r1, handler
    csrw TVEC, r1 || movi r2, 0x100
    movi r3, 0x33
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    raw.s0 0x40000000
    addi r3, r3, 0x10
    stw r3, [r2+0]
    stw r60, [r2+4]
    halt

handler:
    csrr r61, EPC || addi r60, r60, 1
    csrr r62, CAUSE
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
