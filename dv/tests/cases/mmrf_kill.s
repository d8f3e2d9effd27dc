; MMRF, MCFG and template writes cancelled by a precise trap in an older packet

.apb 0x004 0

    movi r1, handler || movi r2, 0x101
    csrw TVEC, r1 || movi r3, 0
    movi r4, 0 || movi r6, 0x200
    movhi r4, 2
    csrw VA_ADDR0, r3
    csrw VA_ADDR1, r4
    vld.m m0.r0, [va0+0]
    vld.m m0.r1, [va0+64]
    vld.m m0.r2, [va0+128]
    vld.w v1, [va0+192]
    vld.w v2, [va0+256]
    nop
    nop
    nop
    nop
    nop
    nop

; the faulting packet and the three after it are cancelled
    ldh r10, [r2+0] || mrow.wr m0.r0, v1
    vld.m m0.r1, [va0+256]
    mcfg 4x4 || vtm.wr tm3, v2
    mcol.wr m0.c2, v2
    nop
    nop
    halt

handler:
    csrr r20, CAUSE || vst.m [va1]+, m0.r0
    csrr r21, MCFG || vst.m [va1]+, m0.r1
    vst.m [va1]+, m0.r2 || vshuf.w v5, v1, tm3
    stw r20, [r6+0]
    stw r21, [r6+4]
    nop
    vst.w [va1]+, v5
    nop
    nop
    nop
    nop
    nop
    nop
    csrr r22, MCFG || vst.m [va1]+, m0.r2
    stw r22, [r6+8]
    halt

.data 0x40000
.word 0x9f767c45, 0x4164d839, 0xbde5c099, 0x5bc8fbbc, 0xcb91ce37, 0xb0c11fde, 0xf1446bea, 0xd76d4330
.word 0xbd69fe29, 0xa6eb8c9e, 0xec1d7da0, 0x87b0b125, 0x076ce2ef, 0xd7210dff, 0x77330bdb, 0xc6a53877
.word 0xf17fd374, 0x3fc1ea36, 0xa6233255, 0x0d464138, 0xe6a16a3b, 0x2827688d, 0x1cfb10f6, 0x5f2dd97f
.word 0x7814e8a2, 0xde527100, 0x3f1f65a8, 0x617959ce, 0x8b33e968, 0x1a1afe87, 0x92edcf45, 0x3fd42359
.word 0x035b7399, 0xbb2edb20, 0x377b9aa2, 0x687c966c, 0x478c281d, 0x2e9c82b1, 0xea959c21, 0xde11cc9d
.word 0xc4069545, 0x63b229f1, 0x28dbd25e, 0xc30d8b76, 0xcc11d357, 0x126a1e48, 0x238642ea, 0x9e30691c
.word 0x9e115e4b, 0x71e0c07e, 0x206f5c66, 0x21da8978, 0x00745130, 0xf8eb18b9, 0xdf1461aa, 0x015c33b2
.word 0x359eeefb, 0xc60a3cab, 0x3729c619, 0xf5cae3bf, 0xfb7ff337, 0x2a759159, 0xdf561d80, 0x2a9eba0c
.word 0x4a0fe75d, 0x504b74ba, 0xf6236bf2, 0x32ea6928, 0x8a0a8c96, 0xe049548e, 0xad864c44, 0xa02fdaa1
.word 0x346c6e2b, 0x2e81d66d, 0xf0e3cd97, 0xf7f35634, 0xb0cde917, 0x3266aa3b, 0xf770c226, 0xf7108e96
.data 0x800c0
.word 0xe4cc4132, 0x621aef57, 0x4c7d6df0, 0x0585a01c, 0x5c76f18a, 0x6a375391, 0x2a7c1880, 0xef901b93, 0x254cb864, 0x43892dfc, 0x10acff00, 0x54f46a69
.data 0x10200
.word 0, 0, 0, 0
.check 0x10200 16
.check 0x60000 0x140
.check 0x800c0 0x40
