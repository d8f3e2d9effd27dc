; -----------------------------------------------------------------------------
; scalar_mac.s : MAC functions and their latency of 3
; -----------------------------------------------------------------------------

    movi r1, 0x1234 || movi r2, -3
    movhi r1, 0x8765 || movi r3, 0x7fff
    movi r4, -1 || movi r5, 100
    movi r6, 0 || movi r7, 0
    movhi r6, 0x8000 || movhi r7, 0x7fff

    mul r10, r1, r2 || movi r11, 1000
    mulh r12, r1, r2
    mulhu r13, r1, r2
    mul r14, r6, r6 || add r20, r10, r0
    mulh r15, r6, r6 || add r21, r12, r0
    mulhu r16, r4, r4 || add r22, r13, r0
    mac r11, r3, r5 || add r23, r14, r0
    mulh r17, r7, r4 || add r24, r15, r0
    mulhu r18, r6, r2 || add r25, r16, r0

; accumulate on the result of the previous MAC, exactly 3 packets later
    msu r11, r5, r5 || add r26, r11, r0
    nop
    nop
    mac r11, r2, r4 || add r27, r11, r0
    nop
    nop
    msu r11, r4, r1
    nop
    nop
    add r28, r11, r0 || add r29, r17, r18

; MAC and ALU results in one packet land in different cycles
    mul r30, r5, r5 || addi r31, r5, 1
    addi r32, r31, 1
    nop
    add r33, r30, r32
    halt
