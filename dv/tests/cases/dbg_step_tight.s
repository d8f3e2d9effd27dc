; -----------------------------------------------------------------------------
; dbg_step_tight.s : single steps in tight mode across a loop end and a branch
; -----------------------------------------------------------------------------

; HALT stops the loop, and eight steps follow, each read back after its
; halt, the last one over the taken branch
.stim 12 apb 004 0000000a
.stim 24 apbr 014
.stim 26 apb 004 0000000c
.stim 40 apbr 014
.stim 42 apbr 070
.stim 44 apb 004 0000000c
.stim 58 apbr 014
.stim 60 apb 004 0000000c
.stim 74 apbr 014
.stim 76 apb 004 0000000c
.stim 90 apbr 014
.stim 92 apb 004 0000000c
.stim 106 apbr 014
.stim 108 apb 004 0000000c
.stim 122 apbr 014
.stim 124 apbr 070
.stim 126 apb 004 0000000c
.stim 140 apbr 014
.stim 142 apb 004 0000000c
.stim 156 apbr 014
.stim 158 apbr 008
.stim 160 apb 004 00000009

    movi r1, 0x100 || movi r2, 4
    movi r3, 0 || movi r4, 0
    loop lp0, r2, body, body_end
    nop
    nop
body:
    addi r3, r3, 1
    mul r4, r3, r3
body_end:
    stw r3, [r1+0]
    br skip
    movi r5, 0xbad
skip:
    movi r5, 0x600d
    stw r5, [r1+4]
    stw r4, [r1+8]
    halt

.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
