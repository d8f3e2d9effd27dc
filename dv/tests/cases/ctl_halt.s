; -----------------------------------------------------------------------------
; ctl_halt.s : halt with work in its own packet and none after it
; -----------------------------------------------------------------------------

    movi r1, 0x80 || movi r2, 0x1111
    movi r3, 0x2222 || movi r4, 7
    mul r5, r2, r4 || stw r2, [r1+0]
    halt || addi r6, r3, 1 || stw r3, [r1+4]
    stw r3, [r1+8]
    addi r7, r3, 2
    halt
.data 0x10080
.word 0, 0, 0, 0
.check 0x10080 16
