; -----------------------------------------------------------------------------
; dbg_wp_timing.s : watchpoint register writes around t + 2 of a matching load
; -----------------------------------------------------------------------------

; A load issued in t compares with the registers of t + 2, and an APB write
; takes effect in the cycle after its access cycle. WP0_CFG is set in t + 1 of
; the first load, which halts, and cleared in t + 2 of the second, which still
; halts. It is set again in t + 2 of the third load, which does not halt, and
; so in t of the fourth, which halts.
.apb 0x050 0x100
.apb 0x054 0x103
.stim 9 apb 058 00000001
.stim 20 apbr 070
.stim 22 apb 004 00000009
.stim 29 apb 058 00000000
.stim 40 apbr 070
.stim 42 apb 004 00000009
.stim 49 apb 058 00000001
.stim 60 apbr 070
.stim 62 apbr 014
.stim 64 apb 004 00000009

    movi r2, 0x100
    nop
    nop
    nop
    nop
    ldw r3, [r2+0]
    nop
    nop
    nop
    nop
    ldw r4, [r2+0]
    nop
    nop
    nop
    nop
    ldw r5, [r2+0]
    nop
    ldw r6, [r2+0]
    nop
    nop
    nop
    nop
    stw r3, [r2+16]
    stw r4, [r2+20]
    stw r5, [r2+24]
    stw r6, [r2+28]
    halt

.data 0x10100
.word 0x12345678, 0, 0, 0, 0, 0, 0, 0
.check 0x10110 16
