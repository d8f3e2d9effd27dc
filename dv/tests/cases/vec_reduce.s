; Cross-lane reductions and vmov.s from every lane

    movi r1, 0x400
    vld.w v1, [va0+0]
    vld.w v2, [va0+64]
    nop
    nop
    nop
    nop
    vred.add r2, v1 || vred.max r3, v1
    vred.min r4, v1 || vred.or r5, v1
    vred.add r6, v2 || vred.max r7, v2
    vred.min r8, v2 || vred.or r9, v2
    vmov.s r10, v1, 0
    vmov.s r11, v1, 1
    vmov.s r12, v1, 2
    vmov.s r13, v1, 3
    vmov.s r14, v1, 4
    vmov.s r15, v1, 5
    vmov.s r16, v1, 6
    vmov.s r17, v1, 7
    vmov.s r18, v1, 8
    vmov.s r19, v1, 9
    vmov.s r20, v1, 10
    vmov.s r21, v1, 11
    vmov.s r22, v1, 12
    vmov.s r23, v1, 13
    vmov.s r24, v1, 14
    vmov.s r25, v1, 15
    stw r2, [r1+0]
    stw r3, [r1+4]
    stw r4, [r1+8]
    stw r5, [r1+12]
    stw r6, [r1+16]
    stw r7, [r1+20]
    stw r8, [r1+24]
    stw r9, [r1+28]
    stw r10, [r1+32]
    stw r11, [r1+36]
    stw r12, [r1+40]
    stw r13, [r1+44]
    stw r14, [r1+48]
    stw r15, [r1+52]
    stw r16, [r1+56]
    stw r17, [r1+60]
    stw r18, [r1+64]
    stw r19, [r1+68]
    stw r20, [r1+72]
    stw r21, [r1+76]
    stw r22, [r1+80]
    stw r23, [r1+84]
    stw r24, [r1+88]
    stw r25, [r1+92]
    halt

.check 0x10400 96

.data 0x40000
    .word 0x7fffffff, 0x00000001, 0x80000000, 0xffffffff, 0x12345678, 0x00000000, 0x7ffffffe, 0x80000001
    .word 0x00010000, 0x00000100, 0xdeadbeef, 0x0000ffff, 0x40000000, 0x40000000, 0x80000000, 0x00000002
.data 0x40040
    .word 1, 2, 3, 4, 5, 6, 7, 8, -9, -10, -11, -12, -13, -14, -15, -16
