; -----------------------------------------------------------------------------
; dbg_wp_wrap.s : watchpoints on accesses that wrap inside their half
; -----------------------------------------------------------------------------

; WP0 watches loads of VMEM 0x0 to 0x3, which a load from 0x1ffe0 reaches by
; wrapping. WP1 watches stores of 0x20000 to 0x20003. A store from 0x1fff0
; wraps inside half 0 and misses it, and a store from 0x3fff8 whose predicate
; enables no byte hits it. At the second halt WP0 moves to a vld.m source.
.apb 0x050 0x0
.apb 0x054 0x3
.apb 0x058 0x5
.apb 0x060 0x20000
.apb 0x064 0x20003
.apb 0x068 0x6
.stim 30 apbr 070
.stim 32 apbr 014
.stim 34 apb 004 00000009
.stim 54 apbr 070
.stim 56 apbr 014
.stim 58 apb 050 00000a3c
.stim 60 apb 054 00000a40
.stim 62 apb 004 00000009
.stim 84 apbr 070
.stim 86 apbr 014
.stim 88 apb 004 00000009

    movi r1, 0xffe0 || movi r2, 0xfff0
    movhi r1, 1 || movhi r2, 1
    movi r3, 0xfff8 || movi r4, 0x0a00
    movhi r3, 3 || movi r5, 7
    csrw VA_ADDR0, r1 || vmov.w v2, r5
    csrw VA_ADDR1, r2
    csrw VA_ADDR2, r3
    csrw VA_ADDR3, r4
    nop
    vld.w v1, [va0+0]
    nop
    nop
    nop
    nop
    vst.w [va1+0], v2
    (vp1) vst.w [va2+0], v2
    nop
    nop
    nop
    nop
    vld.m m0.r0, [va3+0]
    nop
    nop
    nop
    nop
    vst.w [va3+64], v1
    halt

.data 0x5ffe0
.word 0xe3e2e1e0, 0xe7e6e5e4, 0xebeae9e8, 0xefeeedec, 0xf3f2f1f0, 0xf7f6f5f4, 0xfbfaf9f8, 0xfffefdfc
.data 0x40000
.word 0x03020100, 0x07060504, 0x0b0a0908, 0x0f0e0d0c, 0x13121110, 0x17161514, 0x1b1a1918, 0x1f1e1d1c
.data 0x40a00
.word 0x11, 0x12, 0x13, 0x14, 0x15, 0x16, 0x17, 0x18, 0x19, 0x1a, 0x1b, 0x1c, 0x1d, 0x1e, 0x1f, 0x20
.check 0x40000 64
.check 0x5ffc0 64
.check 0x40a40 64
.check 0x60000 64
.check 0x7ffc0 64
