; HALF_CONFLICT taken to a trap handler that records CAUSE, EPC and TVAL

.apb 0x004 0

    movi r1, handler || movi r2, 0
    csrw TVEC, r1 || movhi r2, 2
    csrw VA_ADDR2, r2 || movi r3, 0x100
    csrw VA_ADDR1, r3 || movi r4, 0x300
    vld.w v1, [va0+0]
    vaadd va1, 64
    nop
    nop
    nop
    nop
    vld.w v2, [va1+0] || vst.w [va2+0], v1
    vst.w [va1+0], v1 || vst.w [va0+128], v1
    stw r4, [r4+0]
    halt

handler:
    csrr r10, CAUSE
    csrr r11, EPC
    csrr r12, TVAL
    csrr r13, STATUS
    stw r10, [r4+0]
    stw r11, [r4+4]
    stw r12, [r4+8]
    stw r13, [r4+12]
    halt

.check 0x10300 16
.check 0x40000 512
.check 0x60000 64

.data 0x40000
    .word 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16
