; -----------------------------------------------------------------------------
; trap_illegal_sls.s : ILLEGAL decode trap in SLS (st.x with size code 1) with TRAP_HALT set
; -----------------------------------------------------------------------------

    movi r1, 0x100 || movi r2, 0x5a5a
    addi r3, r2, 1
    stw r2, [r1+0]
    raw.sls 0x48000001
    stw r3, [r1+4] || addi r4, r2, 2
    addi r5, r2, 3
    stw r2, [r1+8]
    halt
.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
