; VAGU post-modify in every mode: linear, stride, circular and bit-reverse

    movi r1, 0x1000 || movi r2, 0x40
    movhi r2, 2 || movi r3, -48
    csrw VA_ADDR1, r1 || movi r4, 1
    csrw VA_ADDR2, r2 || movi r5, 0x5000
    csrw VA_STEP2, r3 || movi r6, 0x100
    csrw VA_MODE2, r4 || movi r7, 0x5080
    csrw VA_BASE4, r5 || movi r8, 80
    csrw VA_LEN4, r6 || movi r9, 2
    csrw VA_ADDR4, r7 || movi r10, 0x5020
    csrw VA_STEP4, r8 || movi r11, -80
    csrw VA_MODE4, r9
    csrw VA_BASE3, r5
    csrw VA_LEN3, r6
    csrw VA_ADDR3, r10
    csrw VA_STEP3, r11
    csrw VA_MODE3, r9 || movi r12, 0x4000
    csrw VA_ADDR5, r12 || movi r13, 32
    csrw VA_STEP5, r13 || movi r14, 3
    csrw VA_MODE5, r14 || movi r15, 0x4000
    movhi r15, 2 || movi r16, 0x6000
    csrw VA_ADDR6, r15 || movhi r16, 2
    csrw VA_ADDR7, r16 || movi r17, 0x1357
    movhi r17, 0x2468
    vmov.w v1, r17
    nop
    nop
    nop

; linear by access size, then stride across the start of half 1
    vst.64.w [va1]+, v1 || vst.4.w [va2]+, v1
    vst.32.w [va1]+, v1 || vst.4.w [va2]+, v1
    vst.16.w [va1]+, v1 || vst.4.w [va2]+, v1
    vst.4.w [va1]+, v1
    vaadd va1, -8192
    vst.4.w [va1]+, v1

; bit-reversed gather of 16 words
    vld.4.w v8, [va5]+
    vld.4.w v9, [va5]+
    vld.4.w v10, [va5]+
    vld.4.w v11, [va5]+
    vld.4.w v12, [va5]+
    vld.4.w v13, [va5]+
    vld.4.w v14, [va5]+ || vst.4.w [va6]+, v8
    vld.4.w v15, [va5]+ || vst.4.w [va6]+, v9
    vld.4.w v16, [va5]+ || vst.4.w [va6]+, v10
    vld.4.w v17, [va5]+ || vst.4.w [va6]+, v11
    vld.4.w v18, [va5]+ || vst.4.w [va6]+, v12
    vld.4.w v19, [va5]+ || vst.4.w [va6]+, v13
    vld.4.w v20, [va5]+ || vst.4.w [va6]+, v14
    vld.4.w v21, [va5]+ || vst.4.w [va6]+, v15
    vld.4.w v22, [va5]+ || vst.4.w [va6]+, v16
    vld.4.w v23, [va5]+ || vst.4.w [va6]+, v17
    vld.4.w v24, [va4]+ || vst.4.w [va6]+, v18
    vld.4.w v25, [va4]+ || vst.4.w [va6]+, v19
    vld.4.w v26, [va4]+ || vst.4.w [va6]+, v20
    vld.4.w v27, [va4]+ || vst.4.w [va6]+, v21
    vld.4.w v28, [va4]+ || vst.4.w [va6]+, v22
    vld.4.w v29, [va4]+ || vst.4.w [va6]+, v23

; circular gathers with a positive and a negative step
    vld.4.w v30, [va3]+ || vst.4.w [va7]+, v24
    vld.4.w v31, [va3]+ || vst.4.w [va7]+, v25
    vld.4.w v2, [va3]+ || vst.4.w [va7]+, v26
    vld.4.w v3, [va3]+ || vst.4.w [va7]+, v27
    vld.4.w v4, [va3]+ || vst.4.w [va7]+, v28
    vld.4.w v5, [va3]+ || vst.4.w [va7]+, v29
    vst.4.w [va7]+, v30
    vst.4.w [va7]+, v31
    vst.4.w [va7]+, v2
    vst.4.w [va7]+, v3
    vst.4.w [va7]+, v4
    vst.4.w [va7]+, v5
    csrr r20, VA_ADDR3
    csrr r21, VA_ADDR4
    csrr r22, VA_ADDR5
    csrr r23, VA_ADDR2 || movi r24, 0x200
    stw r20, [r24+0]
    stw r21, [r24+4]
    stw r22, [r24+8]
    stw r23, [r24+12]
    halt

.check 0x10200 16
.check 0x41000 128
.check 0x5f000 256
.check 0x60000 128
.check 0x7ff80 128
.check 0x64000 64
.check 0x66000 64

.data 0x44000
    .word 0x100, 0x101, 0x102, 0x103, 0x104, 0x105, 0x106, 0x107
    .word 0x108, 0x109, 0x10a, 0x10b, 0x10c, 0x10d, 0x10e, 0x10f
.data 0x45000
    .word 0x500, 0x501, 0x502, 0x503, 0x504, 0x505, 0x506, 0x507, 0x508, 0x509, 0x50a, 0x50b
    .word 0x50c, 0x50d, 0x50e, 0x50f, 0x510, 0x511, 0x512, 0x513, 0x514, 0x515, 0x516, 0x517
    .word 0x518, 0x519, 0x51a, 0x51b, 0x51c, 0x51d, 0x51e, 0x51f, 0x520, 0x521, 0x522, 0x523
    .word 0x524, 0x525, 0x526, 0x527, 0x528, 0x529, 0x52a, 0x52b, 0x52c, 0x52d, 0x52e, 0x52f
    .word 0x530, 0x531, 0x532, 0x533, 0x534, 0x535, 0x536, 0x537, 0x538, 0x539, 0x53a, 0x53b
    .word 0x53c, 0x53d, 0x53e, 0x53f
