; -----------------------------------------------------------------------------
; scalar_imm.s : immediate forms, movi and movhi
; -----------------------------------------------------------------------------

    movi r1, 0x8001 || movi r2, 0x7fff
    movi r3, -32768 || movi r4, 0xffff
    movhi r1, 0xabcd || movhi r2, 0
    mov r5, r1 || movi r6, 0x00f0

; imm10 is sign-extended in every I form
    addi r10, r1, 511 || addi r11, r1, -512
    andi r12, r1, -1 || andi r13, r1, 0x155
    ori r14, r6, -256 || ori r15, r6, 15
    xori r16, r1, -1 || xori r17, r6, 0x1ff

; shift immediates by 0, 1 and 31
    slli r18, r1, 0 || slli r19, r1, 31
    srli r20, r1, 1 || srli r21, r1, 31
    srai r22, r1, 31 || srai r23, r1, 0
    srai r24, r2, 4 || slli r25, r6, 24

; write back to a source in the same packet
    addi r6, r6, 1 || addi r26, r6, 0
    addi r27, r6, 0 || movhi r6, 0x1234
    mov r28, r6
    halt
