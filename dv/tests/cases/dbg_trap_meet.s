; -----------------------------------------------------------------------------
; dbg_trap_meet.s : debug requests that meet a precise and a decode trap
; -----------------------------------------------------------------------------

; TRAP_HALT is clear, and the handler skips the faulting packet. BP0 matches
; the packet after a misaligned load, and the load's trap drops the request
; but keeps the BP0 bit. After rti BP0 matches again and halts the core. HALT
; is then requested inside the window of an ILLEGAL packet, so it is raised
; again after the entry and the core halts at the handler's first packet.
.apb 0x004 0
.apb 0x040 0x8000000b
.stim 40 apbr 070
.stim 42 apbr 014
.stim 44 apb 004 00000001
.stim 52 apb 004 00000002
.stim 72 apbr 070
.stim 74 apbr 014
.stim 76 apbr 008
.stim 78 apb 004 00000001

    movi r60, 0 || movi r1, handler
    csrw TVEC, r1 || movi r2, 0x100
    movi r3, 0
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    ldw r10, [r2+2]
    addi r3, r3, 1
    addi r3, r3, 2
    addi r3, r3, 4
    nop
    nop
    raw.s0 0x40000000
    addi r3, r3, 8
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
