; -----------------------------------------------------------------------------
; trap_dmem_range.s : DMEM_RANGE precise trap with TRAP_HALT set
; -----------------------------------------------------------------------------

    movi r1, 0 || movi r2, 0x99
    movhi r1, 1
    stw r2, [r0+0x100]
    stw r2, [r1+0] || addi r3, r2, 1
    addi r4, r2, 2 || stw r2, [r0+0x104]
    addi r5, r2, 3
    halt
.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
