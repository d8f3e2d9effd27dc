; -----------------------------------------------------------------------------
; scalar_st_ld.s : loads of a stored line in each of the next 6 packets
; -----------------------------------------------------------------------------

    movi r1, 0x400 || movi r2, 0x1234
    movhi r2, 0x5678 || movi r3, 0x4ab
    movi r4, 0x7f

; other bytes of the stored line in the first two packets, then the same bytes
    stw r2, [r1+8]
    ldw r10, [r1+12]
    ldh r11, [r1+2]
    ldw r12, [r1+8]
    ldb r13, [r1+9]
    ldhu r14, [r1+10]
    ldbu r15, [r1+11]

; byte and halfword stores merge into the word
    sth r3, [r1+16]
    ldbu r16, [r1+20]
    nop
    stb r4, [r1+17]
    nop
    nop
    ldw r17, [r1+16]
    ldw r18, [r1+16]
    ldw r19, [r1+16]

; two stores to one line in consecutive packets
    stw r2, [r1+24]
    stw r3, [r1+28]
    ldw r20, [r1+0]
    ldw r21, [r1+24]
    ldw r22, [r1+28]
    nop
    nop
    nop
    halt

.data 0x10400
.word 0x00000000, 0x11111111, 0x22222222, 0x33333333
.word 0x44444444, 0x55555555, 0x66666666, 0x77777777
.check 0x10400 32
