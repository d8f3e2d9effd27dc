; -----------------------------------------------------------------------------
; ctl_csr.s : csrr and csrw of the core CSRs
; -----------------------------------------------------------------------------

    movi r1, 0x123 || movi r2, 0x456
    movi r3, 0x2a5 || movi r4, -1
    movi r5, 0x7ff || movi r6, 0x1234

; read-write registers, read back once the write has committed
    csrw TVEC, r1
    csrw IVEC, r2
    csrw EPC, r3
    csrw BEXP, r4
    csrw SC0, r4
    csrw SC1, r1
    csrw VA_ADDR0, r6
    csrw VA_STEP3, r4
    csrr r10, TVEC
    csrr r11, IVEC
    csrr r12, EPC
    csrr r13, BEXP
    csrr r14, SC0
    csrr r15, SC1
    csrr r16, VA_ADDR0
    csrr r17, VA_STEP3

; read-only registers ignore writes, and unknown numbers read as zero
    csrw CAUSE, r4
    csrw TVAL, r4
    csrw MCFG, r4
    csrw 0x7ff, r4
    csrr r18, CAUSE
    csrr r19, TVAL
    csrr r20, MCFG
    csrr r21, 0x7ff
    csrr r22, STATUS

; loop registers, read once the loop has ended
    loop lp0, 2, body, body_end
body:
    nop
    nop
body_end:
    nop
    nop
    nop
    nop
    csrr r23, LP0_COUNT
    csrr r24, LP0_START
    csrr r25, LP0_END
    halt
