; LP0 and LP1 set up by csrw of START, END and COUNT with the active bit, as a
; handler restores them, then both loops run from the written registers

    movi r1, body0 || movi r2, end0
    movi r3, 3 || movi r4, body1
    movhi r3, 1 || movi r5, end1
    movi r6, 2 || movi r10, 0
    movhi r6, 1 || movi r11, 0

; a register group takes one write in flight at a time
    csrw LP0_START, r1 || movi r12, 0x100
    csrw LP1_START, r4
    nop
    nop
    nop
    csrw LP0_END, r2
    csrw LP1_END, r5
    nop
    nop
    nop
    csrw LP0_COUNT, r3
    csrw LP1_COUNT, r6
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
body0:
    addi r10, r10, 1
    nop
end0:
    addi r11, r11, 2
    csrr r20, LP0_COUNT
    nop
body1:
    addi r10, r10, 16
    nop
end1:
    addi r11, r11, 32
    csrr r21, LP1_COUNT
    csrr r22, LP1_START
    csrr r23, LP1_END
    stw r10, [r12+0]
    stw r11, [r12+4]
    stw r20, [r12+8]
    stw r21, [r12+12]
    stw r22, [r12+16]
    stw r23, [r12+20]
    halt

.data 0x10100
    .word 0, 0, 0, 0, 0, 0
.check 0x10100 24
