; -----------------------------------------------------------------------------
; dbg_wp_space.s : DMEM and VMEM watchpoints see only their own memory
; -----------------------------------------------------------------------------

; WP0 watches DMEM loads of 0x800 to 0x83f and WP1 VMEM accesses of 0x100 to
; 0x103. A vector load of VMEM 0x800 and a DMEM load of 0x100 match neither,
; and a DMEM load of 0x800 halts. WP0 then moves to 0x10800 to 0x1083f, which
; a DMEM address with bits [17:16] zero never reaches.
.apb 0x050 0x800
.apb 0x054 0x83f
.apb 0x058 0x1
.apb 0x060 0x100
.apb 0x064 0x103
.apb 0x068 0x7
.stim 30 apbr 070
.stim 32 apbr 014
.stim 34 apb 050 00010800
.stim 36 apb 054 0001083f
.stim 38 apb 004 00000009

    movi r1, 0x800 || movi r2, 0x100
    csrw VA_ADDR0, r1
    nop
    nop
    nop
    vld.w v1, [va0+0]
    ldw r3, [r2+0]
    nop
    nop
    nop
    nop
    ldw r4, [r1+0]
    nop
    nop
    nop
    nop
    ldw r5, [r1+4]
    nop
    nop
    nop
    nop
    stw r3, [r2+16]
    stw r4, [r2+20]
    stw r5, [r2+24]
    halt

.data 0x10100
.word 0x11111111, 0, 0, 0, 0, 0, 0, 0
.data 0x10800
.word 0x22222222, 0x33333333
.data 0x40800
.word 0x44444444, 0x44444444, 0x44444444, 0x44444444, 0x44444444, 0x44444444, 0x44444444, 0x44444444
.word 0x44444444, 0x44444444, 0x44444444, 0x44444444, 0x44444444, 0x44444444, 0x44444444, 0x44444444
.check 0x10110 16
