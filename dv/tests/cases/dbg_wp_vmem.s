; -----------------------------------------------------------------------------
; dbg_wp_vmem.s : VMEM watchpoints for loads, stores and both, in both streams
; -----------------------------------------------------------------------------

; WP0 watches loads of the single byte 0x20840 and WP1 stores of 0x900 to
; 0x93f. At the second halt WP1 takes loads as well. The last hit comes from
; a kernel packet.
.apb 0x050 0x20840
.apb 0x054 0x20840
.apb 0x058 0x5
.apb 0x060 0x900
.apb 0x064 0x93f
.apb 0x068 0x6
.stim 40 apbr 070
.stim 42 apbr 014
.stim 44 apb 004 00000009
.stim 60 apbr 070
.stim 62 apbr 014
.stim 64 apb 068 00000007
.stim 66 apb 004 00000009
.stim 90 apbr 070
.stim 92 apbr 014
.stim 94 apb 004 00000009
.stim 130 apbr 070
.stim 132 apbr 014
.stim 134 apbr 008
.stim 136 apb 004 00000009

    movi r1, 0x0800 || movi r2, 0x0900
    movhi r1, 2 || movi r3, 0x0a00
    csrw VA_ADDR0, r1 || movi r4, 3
    csrw VA_ADDR1, r2 || vmov.w v1, r4
    csrw VA_ADDR2, r3 || vmov.w v6, r0
    nop
    nop
    nop
    vld.w v2, [va0+0]
    vld.w v3, [va0+64]
    nop
    nop
    nop
    nop
    vst.w [va1+0], v1
    nop
    nop
    nop
    nop
    vld.w v4, [va1+0]
    vld.w v5, [va1+64]
    vld.4.w v6, [va1+60]
    nop
    nop
    nop
    nop
    nop
    start_l kb_load
    wait
    vst.w [va2+0], v2
    vst.w [va2+64], v3
    vst.w [va2+128], v4
    vst.w [va2+192], v5
    vst.w [va2+256], v6
    vst.w [va2+320], v7
    halt

.org 0x100
.kernel kb_load
    nop
    vld.w v7, [va0+1]
    nop
.endkernel

.data 0x60800
.word 0x03020100, 0x07060504, 0x0b0a0908, 0x0f0e0d0c, 0x13121110, 0x17161514, 0x1b1a1918, 0x1f1e1d1c
.word 0x23222120, 0x27262524, 0x2b2a2928, 0x2f2e2d2c, 0x33323130, 0x37363534, 0x3b3a3938, 0x3f3e3d3c
.word 0x43424140, 0x47464544, 0x4b4a4948, 0x4f4e4d4c, 0x53525150, 0x57565554, 0x5b5a5958, 0x5f5e5d5c
.word 0x63626160, 0x67666564, 0x6b6a6968, 0x6f6e6d6c, 0x73727170, 0x77767574, 0x7b7a7978, 0x7f7e7d7c
.data 0x40940
.word 0x83828180, 0x87868584, 0x8b8a8988, 0x8f8e8d8c, 0x93929190, 0x97969594, 0x9b9a9998, 0x9f9e9d9c
.word 0xa3a2a1a0, 0xa7a6a5a4, 0xabaaa9a8, 0xafaeadac, 0xb3b2b1b0, 0xb7b6b5b4, 0xbbbab9b8, 0xbfbebdbc
.check 0x40a00 384
