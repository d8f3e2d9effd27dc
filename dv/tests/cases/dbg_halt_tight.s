; -----------------------------------------------------------------------------
; dbg_halt_tight.s : CTRL.HALT inside a tight-mode loop, then RUN
; -----------------------------------------------------------------------------

; HALT is requested in 21, and the core halts in 27 in the middle of the loop.
; HALT written while halted, STEP and RUN written while running, and the HALT
; bit beside RUN while halted have no effect, and only an effective RUN
; clears DBG_CAUSE.
.stim 20 apb 004 0000000a
.stim 30 apbr 070
.stim 32 apb 004 0000000a
.stim 34 apbr 070
.stim 36 apbr 014
.stim 38 apbr 008
.stim 40 apbr 004
.stim 42 apb 004 0000000b
.stim 48 apbr 070
.stim 50 apb 004 0000000c
.stim 52 apb 004 00000009
.stim 60 apbr 070

    movi r1, 0x80 || movi r2, 0
    movi r3, 40
    loop lp0, r3, body, body_end
    nop
body:
    addi r2, r2, 3
    nop
body_end:
    stw r2, [r1+0]
    movi r4, 0x5a5a
    stw r4, [r1+4]
    halt

.data 0x10080
.word 0, 0
.check 0x10080 8
