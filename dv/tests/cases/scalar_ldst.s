; -----------------------------------------------------------------------------
; scalar_ldst.s : every DMEM access size, sign and address mode
; -----------------------------------------------------------------------------

    movi r1, 0x200 || movi r2, 0x7ffc
    movi r3, 4 || movi r4, 0x8000
    movi r5, 0x3a5 || movi r6, -2
    movi r7, 0xff80 || movi r8, 0

; base plus offset: positive, negative and zero offsets
    ldb r10, [r1+0]
    ldbu r11, [r1+0]
    ldh r12, [r1+2]
    ldhu r13, [r1+2]
    ldw r14, [r1+4]
    ldb r15, [r1+511]
    ldw r16, [r4-4]
    ldhu r17, [r2+2]

; stores of each size, then read back whole words
    stb r7, [r1+32]
    sth r7, [r1+34]
    stw r5, [r1+36]
    stb r6, [r1+40]
    sth r6, [r1+42]
    stw r6, [r1+44]
    ldw r18, [r1+32]
    ldw r19, [r1+40]

; post-modify walks the base and writes it back with latency 1
    mov r20, r1
    ldw.pm r21, [r20], 4
    ldh.pm r22, [r20], 2
    ldhu.pm r23, [r20], -6
    ldb.pm r24, [r20], 3
    ldbu.pm r25, [r20], 1
    mov r26, r20
    movi r27, 0x240
    stw.pm r5, [r27], 4
    sth.pm r5, [r27], 2
    stb.pm r5, [r27], -1
    stb.pm r7, [r27], 0
    mov r28, r27

; indexed loads and stores
    movi r30, 0x2c0 || movi r31, 8
    ld.x.b r32, [r1+r3]
    ld.x.bu r33, [r1+r3]
    ld.x.h r34, [r1+r3]
    ld.x.hu r35, [r1+r3]
    ld.x.w r36, [r1+r3]
    st.x.w r6, [r30+r31]
    st.x.h r5, [r30+r3]
    st.x.b r7, [r30+r8]
    nop
    nop
    ld.x.w r37, [r30+r31]
    ld.x.w r38, [r30+r3]
    ld.x.w r39, [r30+r8]

; the top of the DMEM
    movi r40, 0xfffc
    stw r5, [r40+0]
    nop
    nop
    ldw r41, [r40+0]
    nop
    nop
    add r42, r41, r18
    halt

.data 0x10200
.word 0x8281f0e1, 0xc3b4a596, 0x12345678, 0x9abcdef0
.space 16
.word 0, 0, 0, 0, 0, 0, 0, 0
.data 0x10240
.word 0x55555555, 0x66666666
.data 0x102c0
.word 0x01020304, 0x05060708, 0x090a0b0c
.data 0x103fc
.word 0xfeedface
.data 0x17ff8
.word 0x0badcafe, 0xdeadbeef
.data 0x1fff8
.word 0x13579bdf, 0x2468ace0
.check 0x10200 0x100
.check 0x1fff8 8
