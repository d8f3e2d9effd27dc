; -----------------------------------------------------------------------------
; dbg_wp_vstm.s : watchpoints on vld.m and vst.m, in both streams
; -----------------------------------------------------------------------------

; WP0 watches loads of the single byte 0x00845, inside the 64 bytes of the
; vld.m at 0x00840. WP1 watches stores of the last byte of the vst.m at
; 0x20a00. After RUN, WP1 moves to the first byte of the kernel's vst.m at
; 0x20a40, and WP0 to a byte just past the SU's second vld.m, which must not
; match.
.apb 0x050 0x00845
.apb 0x054 0x00845
.apb 0x058 0x5
.apb 0x060 0x20a3f
.apb 0x064 0x20a3f
.apb 0x068 0x6

    movi r1, 0x0800 || movi r2, 0x0a00
    movhi r2, 2 || movi r4, 3
    csrw VA_ADDR0, r1 || movi r3, 0x100
    csrw VA_ADDR1, r2 || vmov.w v1, r4
    vmov.w v2, r3
    nop
    nop
    nop
    mrow.wr m0.r0, v1
    mrow.wr m0.r1, v2
    nop
    nop
    nop
    nop
    nop
    nop
    vld.m m0.r2, [va0+0x40]
    nop
    nop
    nop
    nop
    nop
    nop
    vst.m [va1+0], m0.r2
    nop
    nop
    nop
    nop
    nop
    nop
    vld.m m0.r3, [va0+0x80]
    nop
    nop
    nop
    nop
    nop
    nop
    start_l kb_store
    wait
    vst.m [va1+0x80], m0.r3
    vst.m [va1+0xc0], m0.r0
    halt

.org 0x100
.kernel kb_store
    nop
    vst.m [va1+0x40], m0.r1
    nop
.endkernel

.data 0x40800
.word 0x03020100, 0x07060504, 0x0b0a0908, 0x0f0e0d0c, 0x13121110, 0x17161514, 0x1b1a1918, 0x1f1e1d1c
.word 0x23222120, 0x27262524, 0x2b2a2928, 0x2f2e2d2c, 0x33323130, 0x37363534, 0x3b3a3938, 0x3f3e3d3c
.word 0x43424140, 0x47464544, 0x4b4a4948, 0x4f4e4d4c, 0x53525150, 0x57565554, 0x5b5a5958, 0x5f5e5d5c
.word 0x63626160, 0x67666564, 0x6b6a6968, 0x6f6e6d6c, 0x73727170, 0x77767574, 0x7b7a7978, 0x7f7e7d7c
.word 0x83828180, 0x87868584, 0x8b8a8988, 0x8f8e8d8c, 0x93929190, 0x97969594, 0x9b9a9998, 0x9f9e9d9c
.word 0xa3a2a1a0, 0xa7a6a5a4, 0xabaaa9a8, 0xafaeadac, 0xb3b2b1b0, 0xb7b6b5b4, 0xbbbab9b8, 0xbfbebdbc
.word 0xc3c2c1c0, 0xc7c6c5c4, 0xcbcac9c8, 0xcfcecdcc, 0xd3d2d1d0, 0xd7d6d5d4, 0xdbdad9d8, 0xdfdedddc
.word 0xe3e2e1e0, 0xe7e6e5e4, 0xebeae9e8, 0xefeeedec, 0xf3f2f1f0, 0xf7f6f5f4, 0xfbfaf9f8, 0xfffefdfc
.check 0x60a00 256
.stim 29 apbr 070
.stim 31 apbr 014
.stim 33 apb 050 000008c0
.stim 35 apb 054 000008c0
.stim 37 apb 004 00000009
.stim 54 apbr 070
.stim 56 apbr 014
.stim 58 apb 060 00020a40
.stim 60 apb 064 00020a40
.stim 62 apb 004 00000009
.stim 95 apbr 070
.stim 97 apbr 014
.stim 99 apbr 008
.stim 101 apb 004 00000009
