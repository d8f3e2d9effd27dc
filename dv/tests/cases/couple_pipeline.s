; -----------------------------------------------------------------------------
; couple_pipeline.s : scalar gains computed and pushed while kernels apply them
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0800
    csrw VA_ADDR0, r1 || movi r20, 0x0200
    csrw VA_ADDR1, r2 || movi r3, 4
    ibpf kb_gain
    ldw r10, [r20+0]
    ldw r11, [r20+4]
    addi r20, r20, 8
    nop
    bpush r10
    bpush r11

; each block runs on the SIMD side while the SU prepares the next block's gains
    loop lp0, r3, block, block_end
    nop
    nop
block:
    start_l kb_gain
    ldw r10, [r20+0]
    ldw r11, [r20+4]
    addi r20, r20, 8
    mul r12, r10, r10
    mul r13, r11, r10
    nop
    nop
    srai r12, r12, 14 || srai r13, r13, 14
    bpush r12
    bpush r13
block_end:
    wait

    csrr r14, BCQ_COUNT
    nop
    stw r14, [r0+0x100]
    halt

.org 0x100
.kernel kb_gain
    vld.w v4, [va1]+
    vld.w v5, [va1]+
    nop
    nop
    nop
    nop
    vcmul.vq v6, v4, bcq
    vcmul.vq v7, v5, bcq
    nop
    nop
    nop
    vst.w [va0]+, v6
    vst.w [va0]+, v7
.endkernel

.data 0x10200
    .word 0x00004000, 0x40000000, 0x00002000, 0x7fff0000, 0x0000c000, 0x12345678
    .word 0x00001000, 0xffff0001, 0x00003000, 0x00005000

.data 0x40800
    .word 0x7fff8000, 0x10002000, 0x3fffc001, 0x00010001, 0x12345678, 0x9abcdef0, 0x0badf00d, 0xdeadbeef
    .word 0x11111111, 0x22222222, 0x33333333, 0x44444444, 0x55555555, 0x66666666, 0x77777777, 0x88888888
    .word 0x01020304, 0x05060708, 0x090a0b0c, 0x0d0e0f10, 0x11121314, 0x15161718, 0x191a1b1c, 0x1d1e1f20
    .word 0x21222324, 0x25262728, 0x292a2b2c, 0x2d2e2f30, 0x31323334, 0x35363738, 0x393a3b3c, 0x3d3e3f40
    .word 0x41424344, 0x45464748, 0x494a4b4c, 0x4d4e4f50, 0x51525354, 0x55565758, 0x595a5b5c, 0x5d5e5f60
    .word 0x61626364, 0x65666768, 0x696a6b6c, 0x6d6e6f70, 0x71727374, 0x75767778, 0x797a7b7c, 0x7d7e7f80
    .word 0x81828384, 0x85868788, 0x898a8b8c, 0x8d8e8f90, 0x91929394, 0x95969798, 0x999a9b9c, 0x9d9e9fa0
    .word 0xa1a2a3a4, 0xa5a6a7a8, 0xa9aaabac, 0xadaeafb0, 0xb1b2b3b4, 0xb5b6b7b8, 0xb9babbbc, 0xbdbebfc0
    .word 0x52e6b438, 0xf2a74de4, 0x269e0d37, 0x6513270e, 0xa6a3a450, 0x0c5c7fd0, 0x128b2f33, 0xd23f0824
    .word 0x892f902b, 0x1818e811, 0x5d9dc9f8, 0x9531985d, 0x0ed90475, 0xe8e25d94, 0x81e74ef5, 0x36f675cc
    .word 0x099950d8, 0x1600a35a, 0x6f03675a, 0x6b0d549b, 0x11e20b8f, 0x3d9c1724, 0x1738f7d9, 0x8d116ece
    .word 0x6cad4a26, 0x0f21ddb6, 0xd3ac94af, 0x90c192cf, 0x1fb17c23, 0xf28c105d, 0x39263059, 0xa170b338
    .word 0xa09f76b5, 0x953f48f1, 0xf29d0da9, 0x0fd630f1, 0x93bd04cf, 0x95e60af5, 0x658cda14, 0x0cb1e29c
    .word 0xf9ebdacc, 0x3898d190, 0x0becd7b0, 0x8e81973e, 0xdbc496cb, 0x2217bead, 0x4a23d596, 0x6b4cb242
    .word 0x24ede6a4, 0x8a6a63ec, 0x1e27a1c0, 0x92276658, 0x4ef8aa38, 0x8f6d0558, 0xd0eda82f, 0xae97ba94
    .word 0x2e44158b, 0x1a61dbe2, 0x94e3bf91, 0x923a7369, 0xa38fd547, 0x301850c5, 0x5f557203, 0x18f135d2

.check 0x10100 8
.check 0x40400 512
