; -----------------------------------------------------------------------------
; dbg_wp_decode.s : watchpoint requests inside the window of a decode trap
; -----------------------------------------------------------------------------

; WP0 watches loads of DMEM 0x100 and WP1 loads of 0x104. Each matching load is
; followed by an ILLEGAL packet one or two packets later, so the request of
; t + 3 falls in the trap's window. With TRAP_HALT clear the core halts at the
; handler's first packet without issuing it. The third match has TRAP_HALT
; set, so the core halts with the trap, and RUN with it clear takes the trap
; again into the handler.
.apb 0x004 0
.apb 0x050 0x100
.apb 0x054 0x100
.apb 0x058 0x1
.apb 0x060 0x104
.apb 0x064 0x107
.apb 0x068 0x1

    movi r60, 0 || movi r1, handler
    csrw TVEC, r1 || movi r2, 0x100
    movi r3, 0x33
    addi r3, r3, 1
    addi r3, r3, 1
    ldw r5, [r2+0]
    raw.s0 0x40000000
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    ldw r6, [r2+4]
    addi r3, r3, 1
    raw.s0 0x40000000
    addi r3, r3, 1
    addi r3, r3, 1
    addi r3, r3, 1
    ldw r7, [r2+0]
    raw.s0 0x40000000
    addi r3, r3, 0x10
    addi r3, r3, 1
    stw r3, [r2+8]
    stw r60, [r2+12]
    stw r5, [r2+16]
    stw r6, [r2+20]
    stw r7, [r2+24]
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
.word 0x11111111, 0x22222222, 0, 0, 0, 0, 0, 0
.check 0x10100 32
.stim 20 apbr 070
.stim 22 apbr 014
.stim 24 apbr 00c
.stim 26 apb 004 00000001
.stim 56 apbr 070
.stim 58 apbr 014
.stim 60 apb 004 00000009
.stim 86 apbr 070
.stim 88 apbr 014
.stim 90 apbr 008
.stim 92 apbr 00c
.stim 94 apb 004 00000001
