; -----------------------------------------------------------------------------
; dbg_bp_su.s : SU breakpoints in a loop and on a branch target, resumed past
; -----------------------------------------------------------------------------

; BP0 stops every pass at the loop END, BP1 is not enabled, BP2 names the
; kernel and so never the SU, and BP3 stops on the branch target. BP0 is
; cleared while the core is halted at its third hit.
.apb 0x040 0x80000007
.apb 0x044 0x00000009
.apb 0x048 0x8001000a
.apb 0x04c 0x8000000d
.stim 20 apbr 070
.stim 22 apbr 014
.stim 24 apb 004 00000009
.stim 40 apbr 070
.stim 42 apbr 014
.stim 44 apb 004 00000009
.stim 60 apbr 014
.stim 62 apb 040 00000007
.stim 64 apbr 040
.stim 66 apb 004 00000009
.stim 90 apbr 070
.stim 92 apbr 014
.stim 94 apb 004 00000009

    movi r1, 0x100 || movi r2, 3
    movi r3, 0 || movi r4, 0
    loop lp0, r2, body, body_end
    nop
    nop
body:
    addi r3, r3, 1
    addi r4, r4, 2
body_end:
    nop
    nop
    nop
    nop
    br target
    movi r5, 0xbad
target:
    movi r5, 0x600d
    stw r3, [r1+0]
    stw r4, [r1+4]
    stw r5, [r1+8]
    halt

.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
