; -----------------------------------------------------------------------------
; dbg_bp_decode.s : a breakpoint on a packet with a decode trap
; -----------------------------------------------------------------------------

; BP0 names the ILLEGAL packet, which therefore neither issues nor traps, and
; the core halts in front of it. RUN passes the breakpoint, the packet takes its
; trap, and the handler skips it.
.apb 0x004 0
.apb 0x040 0x80000008
.stim 20 apbr 070
.stim 22 apbr 014
.stim 24 apbr 00c
.stim 26 apb 004 00000001

    movi r60, 0 || movi r1, handler
    csrw TVEC, r1 || movi r2, 0x100
    movi r3, 0x33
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
