; Queue and scalar forms of the vector operations in both V slots, a
; halfword load with post-modify, bpop from the SU, and vector stores with
; circular and bit-reversed post-modify

; operands and queue words
    movi r1, 0x1234 || movi r2, 0x0203
    movhi r1, 0x0567 || movi r3, 0x7f01
    movi r4, -300 || movi r5, 0x0010
    vmov.w v1, r1 || bpush r2
    vmov.w v2, r3 || bpush r3
    vmov.w v3, r4 || bpush r4
    bpush r5
    bpush r1
    bpush r2
    movi r6, 0x1080 || bpush r3
    nop
    nop
    nop

; queue forms, two pops a packet
    vcmac.zero acc0, v1, bcq || vcmac.zero acc1, v2, bcq
    vcmul v4, v1, bcq || vcmul v5, v2, bcq
    vcmp.lt.h vp1, v1, bcq || vcmp.eq.w vp2, v3, bcq

; scalar forms in V1 as well
    vcmp.ge.h vp3, v1, r2 || vcmp.ne.b vp4, v2, r3
    vmulq v6, v1, r5 || vmulq v7, v2, r1
    bpop va3
    movi r11, 0x200
    ldh.pm r10, [r11], 2
    ldh.pm r12, [r11], 2
    nop
    vacc.rd v8, acc0, 0 || vacc.rd v9, acc1, 4
    vsel v10, vp1, v1, v2
    vsel v11, vp3, v3, v2
    nop
    nop
    nop

; circular and bit-reversed stores
    movi r13, 0x5000 || movi r14, 0x100
    csrw VA_BASE1, r13 || movi r15, 80
    csrw VA_LEN1, r14 || movi r16, 2
    csrw VA_ADDR1, r6 || movi r17, 0x6000
    csrw VA_STEP1, r15 || movi r18, 32
    csrw VA_MODE1, r16 || movi r19, 3
    csrw VA_STEP2, r18 || movhi r17, 2
    csrw VA_MODE2, r19
    csrw VA_ADDR2, r17
    nop
    nop
    nop
    vst.w [va1]+, v4 || vst.4.w [va2]+, v1
    vst.w [va1]+, v5 || vst.4.w [va2]+, v2
    vst.w [va1]+, v6 || vst.4.w [va2]+, v3
    vst.w [va1]+, v7 || vst.4.w [va2]+, v4
    vst.w [va1]+, v8 || vst.4.w [va2]+, v5
    vst.w [va1]+, v9 || vst.4.w [va2]+, v6
    vst.w [va1]+, v10 || vst.4.w [va2]+, v7
    vst.w [va1]+, v11 || vst.4.w [va2]+, v8
    csrr r20, VA_ADDR1 || movi r24, 0x300
    csrr r21, VA_ADDR2
    csrr r22, VA_ADDR3
    stw r10, [r24+0]
    stw r12, [r24+4]
    stw r20, [r24+8]
    stw r21, [r24+12]
    stw r22, [r24+16]
    stw r11, [r24+20]
    halt

.check 0x10300 32
.check 0x45000 256
.check 0x66000 128

.data 0x10200
    .word 0x8001f00f, 0x12347ffe
