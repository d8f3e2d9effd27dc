; -----------------------------------------------------------------------------
; dbg_wp_dmem.s : DMEM watchpoints for loads, stores and both, at their edges
; -----------------------------------------------------------------------------

; WP0 watches loads of 0x104 to 0x107 and WP1 stores of 0x120 to 0x123. At the
; third halt WP1 is moved to 0x122 to 0x123 for loads and stores.
.apb 0x050 0x104
.apb 0x054 0x107
.apb 0x058 0x1
.apb 0x060 0x120
.apb 0x064 0x123
.apb 0x068 0x2
.stim 22 apbr 070
.stim 24 apbr 014
.stim 26 apb 004 00000009
.stim 44 apbr 070
.stim 46 apbr 014
.stim 48 apb 004 00000009
.stim 66 apbr 070
.stim 68 apbr 014
.stim 70 apb 060 00000122
.stim 72 apb 068 00000003
.stim 74 apbr 068
.stim 76 apb 004 00000009
.stim 96 apbr 070
.stim 98 apbr 014
.stim 100 apb 004 00000009

    movi r1, 0x100 || movi r2, 0x77
    nop
    ldw r3, [r1+0]
    stw r2, [r1+4]
    ldb r4, [r1+8]
    ldw r5, [r1+32]
    ldb r6, [r1+4]
    nop
    nop
    nop
    nop
    ldh r7, [r1+6]
    nop
    nop
    nop
    nop
    stb r2, [r1+35]
    nop
    nop
    nop
    nop
    stw r2, [r1+28]
    ldw r8, [r1+36]
    ldh r9, [r1+34]
    nop
    nop
    nop
    nop
    stw r3, [r1+64]
    stw r4, [r1+68]
    stw r5, [r1+72]
    stw r6, [r1+76]
    stw r7, [r1+80]
    stw r8, [r1+84]
    stw r9, [r1+88]
    halt

.data 0x10100
.word 0x11111111, 0x22222222, 0x33333333, 0x44444444
.word 0x55555555, 0x66666666, 0x77777777, 0x88888888
.word 0x99999999, 0xaaaaaaaa, 0xbbbbbbbb, 0xcccccccc
.word 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0
.check 0x10100 96
