; -----------------------------------------------------------------------------
; scalar_alu.s : ALU functions in S0 and S1 with corner operands
; -----------------------------------------------------------------------------

    movi r1, 0x5678 || movi r2, -1
    movhi r1, 0x1234 || movi r3, 0
    movi r4, 0 || movi r5, 31
    movhi r4, 0x8000 || movi r6, 1
    movi r7, 0x7fff || movi r8, 32

; add and sub wrap at 32 bits
    add r10, r1, r2 || sub r11, r1, r2
    add r12, r4, r2 || sub r13, r4, r6
    and r14, r1, r2 || or r15, r1, r3
    xor r16, r1, r2 || xor r17, r1, r1

; shifts by 0, 1, 31 and an amount with bits above 4
    sll r18, r1, r3 || sll r19, r1, r5
    srl r20, r4, r5 || sra r21, r4, r5
    srl r22, r1, r3 || sra r23, r1, r6
    sll r24, r1, r8 || sra r25, r2, r5

; set-less-than, signed and unsigned
    slt r26, r4, r6 || sltu r27, r4, r6
    slt r28, r2, r3 || sltu r29, r2, r3
    slt r30, r6, r6 || sltu r31, r3, r2

; minimum and maximum, signed and unsigned
    min r32, r4, r6 || max r33, r4, r6
    minu r34, r4, r6 || maxu r35, r4, r6
    min r36, r2, r3 || maxu r37, r2, r3

; leading zeros and absolute value
    clz r38, r3 || clz r39, r2
    clz r40, r6 || clz r41, r1
    abs r42, r4 || abs r43, r2
    abs r44, r7 || abs r45, r3

; a packet reads its operands before its own writes land
    add r1, r1, r6 || add r46, r1, r3
    add r47, r1, r3 || sub r1, r3, r1
    add r48, r1, r3
    halt
