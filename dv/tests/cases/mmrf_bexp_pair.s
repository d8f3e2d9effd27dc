; vbfp.red0 and vbfp.red1 in one packet: both scales written, BEXP adds both

    movi r1, 0x7000 || movi r2, 0x0123
    movhi r2, 0x4000 || movi r3, 0x100
    vmov.w v1, r1 || vmov.w v2, r2
    nop
    nop
    nop
    vbfly v4, v1, v2
    nop
    nop
    nop
    vbfp.red0 || vbfp.red1
    nop
    nop
    nop
    nop
    csrr r5, BEXP
    csrr r6, SC0
    csrr r7, SC1
    stw r5, [r3+0]
    stw r6, [r3+4]
    stw r7, [r3+8]
    vbfly.sc0 v6, v4, v5
    nop
    nop
    nop
    vbfp.red1
    nop
    nop
    nop
    nop
    csrr r8, BEXP
    stw r8, [r3+12]
    halt

.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
