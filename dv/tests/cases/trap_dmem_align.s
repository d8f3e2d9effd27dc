; -----------------------------------------------------------------------------
; trap_dmem_align.s : DMEM_ALIGN precise trap with TRAP_HALT set
; -----------------------------------------------------------------------------

    movi r1, 0x102 || movi r2, 0x77
    addi r3, r2, 1
    stw r2, [r1+2]
    ldw r4, [r1+0] || addi r5, r2, 5
    addi r6, r2, 6 || stw r2, [r1+6]
    addi r7, r2, 7
    mul r8, r2, r2
    halt
.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
