; -----------------------------------------------------------------------------
; cnt_dma_beats.s : CNT_DMA_BEATS of the program's own transfers, without the
; background DMA
; -----------------------------------------------------------------------------
;! background off
;! reference dma

.equ CNT_CTRL 0x300
.equ CNT_RESERVED 0x301
.equ CNT_CYCLE_LO 0x302
.equ CNT_CYCLE_HI 0x303
.equ CNT_ISSUE_SU 0x304
.equ CNT_ISSUE_SEQ 0x305
.equ CNT_HOLD_WAIT 0x306
.equ CNT_HOLD_START 0x307
.equ CNT_HOLD_PUSH 0x308
.equ CNT_HOLD_DEBUG 0x309
.equ CNT_HOLD_POP 0x30A
.equ CNT_HOLD_REFILL 0x30B
.equ CNT_LATE_TRIG 0x30C
.equ CNT_DMA_BEATS 0x30D

    csrr r10, CNT_DMA_BEATS

; channel 0, AXI to VMEM, 16 read beats
    movi r1, 0x1000
    movhi r1, 0x8000
    csrw 0x100, r1
    movi r1, 0x2000
    csrw 0x101, r1
    movi r1, 0x100
    csrw 0x102, r1
    movi r1, 0x2
    csrw 0x103, r1
    movi r1, 0x1
    csrw 0x104, r1
    movi r1, 0x100
    csrw 0x105, r1
    movi r1, 0x100
    csrw 0x106, r1
    movi r1, 0x0
    csrw 0x107, r1
    movi r1, 0x0
    csrw 0x108, r1
    movi r1, 0x4
    csrw 0x109, r1

; channel 1, DMEM to AXI, 12 write beats
    movi r1, 0x1000
    csrw 0x110, r1
    movi r1, 0x4000
    movhi r1, 0x8000
    csrw 0x111, r1
    movi r1, 0x80
    csrw 0x112, r1
    movi r1, 0x1
    csrw 0x113, r1
    movi r1, 0x3
    csrw 0x114, r1
    movi r1, 0x0
    csrw 0x115, r1
    movi r1, 0x0
    csrw 0x116, r1
    movi r1, 0x80
    csrw 0x117, r1
    movi r1, 0x80
    csrw 0x118, r1
    movi r1, 0x2
    csrw 0x119, r1

; channel 2, AXI to AXI, 2 read and 2 write beats
    movi r1, 0x2000
    movhi r1, 0x8000
    csrw 0x120, r1
    movi r1, 0x3000
    movhi r1, 0x8000
    csrw 0x121, r1
    movi r1, 0x40
    csrw 0x122, r1
    movi r1, 0x1
    csrw 0x123, r1
    movi r1, 0x1
    csrw 0x124, r1
    movi r1, 0x0
    csrw 0x125, r1
    movi r1, 0x0
    csrw 0x126, r1
    movi r1, 0x0
    csrw 0x127, r1
    movi r1, 0x0
    csrw 0x128, r1
    movi r1, 0x0
    csrw 0x129, r1

; channel 3, an invalid descriptor that moves nothing
    movi r1, 0x2000
    movhi r1, 0x8000
    csrw 0x130, r1
    movi r1, 0x5000
    movhi r1, 0x8000
    csrw 0x131, r1
    movi r1, 0x0
    csrw 0x132, r1
    movi r1, 0x1
    csrw 0x133, r1
    movi r1, 0x1
    csrw 0x134, r1
    movi r1, 0x0
    csrw 0x135, r1
    movi r1, 0x0
    csrw 0x136, r1
    movi r1, 0x0
    csrw 0x137, r1
    movi r1, 0x0
    csrw 0x138, r1
    movi r1, 0x0
    csrw 0x139, r1

    csrr r11, CNT_DMA_BEATS
    movi r2, 1
    csrw 0x10A, r2
    csrw 0x11A, r2
    csrw 0x12A, r2
    csrw 0x13A, r2
    movi r6, 20
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop
    halt

.data 0x80001000
    .word 0x01000193
    .word 0x9f377b44
    .word 0x3d6ef4f5
    .word 0xdba66ea6
    .word 0x79dde857
    .word 0x18156208
    .word 0xb64cdbb9
    .word 0x5484556a
    .word 0xf2bbcf1b
    .word 0x90f348cc
    .word 0x2f2ac27d
    .word 0xcd623c2e
    .word 0x6b99b5df
    .word 0x09d12f90
    .word 0xa808a941
    .word 0x464022f2
    .word 0xe4779ca3
    .word 0x82af1654
    .word 0x20e69005
    .word 0xbf1e09b6
    .word 0x5d558367
    .word 0xfb8cfd18
    .word 0x99c476c9
    .word 0x37fbf07a
    .word 0xd6336a2b
    .word 0x746ae3dc
    .word 0x12a25d8d
    .word 0xb0d9d73e
    .word 0x4f1150ef
    .word 0xed48caa0
    .word 0x8b804451
    .word 0x29b7be02
    .word 0xc7ef37b3
    .word 0x6626b164
    .word 0x045e2b15
    .word 0xa295a4c6
    .word 0x40cd1e77
    .word 0xdf049828
    .word 0x7d3c11d9
    .word 0x1b738b8a
    .word 0xb9ab053b
    .word 0x57e27eec
    .word 0xf619f89d
    .word 0x9451724e
    .word 0x3288ebff
    .word 0xd0c065b0
    .word 0x6ef7df61
    .word 0x0d2f5912
    .word 0xab66d2c3
    .word 0x499e4c74
    .word 0xe7d5c625
    .word 0x860d3fd6
    .word 0x2444b987
    .word 0xc27c3338
    .word 0x60b3ace9
    .word 0xfeeb269a
    .word 0x9d22a04b
    .word 0x3b5a19fc
    .word 0xd99193ad
    .word 0x77c90d5e
    .word 0x1600870f
    .word 0xb43800c0
    .word 0x526f7a71
    .word 0xf0a6f422
    .word 0x8ede6dd3
    .word 0x2d15e784
    .word 0xcb4d6135
    .word 0x6984dae6
    .word 0x07bc5497
    .word 0xa5f3ce48
    .word 0x442b47f9
    .word 0xe262c1aa
    .word 0x809a3b5b
    .word 0x1ed1b50c
    .word 0xbd092ebd
    .word 0x5b40a86e
    .word 0xf978221f
    .word 0x97af9bd0
    .word 0x35e71581
    .word 0xd41e8f32
    .word 0x725608e3
    .word 0x108d8294
    .word 0xaec4fc45
    .word 0x4cfc75f6
    .word 0xeb33efa7
    .word 0x896b6958
    .word 0x27a2e309
    .word 0xc5da5cba
    .word 0x6411d66b
    .word 0x0249501c
    .word 0xa080c9cd
    .word 0x3eb8437e
    .word 0xdcefbd2f
    .word 0x7b2736e0
    .word 0x195eb091
    .word 0xb7962a42
    .word 0x55cda3f3
    .word 0xf4051da4
    .word 0x923c9755
    .word 0x30741106
    .word 0xceab8ab7
    .word 0x6ce30468
    .word 0x0b1a7e19
    .word 0xa951f7ca
    .word 0x4789717b
    .word 0xe5c0eb2c
    .word 0x83f864dd
    .word 0x222fde8e
    .word 0xc067583f
    .word 0x5e9ed1f0
    .word 0xfcd64ba1
    .word 0x9b0dc552
    .word 0x39453f03
    .word 0xd77cb8b4
    .word 0x75b43265
    .word 0x13ebac16
    .word 0xb22325c7
    .word 0x505a9f78
    .word 0xee921929
    .word 0x8cc992da
    .word 0x2b010c8b
    .word 0xc938863c
    .word 0x676fffed
    .word 0x05a7799e
    .word 0xa3def34f
    .word 0x42166d00
    .word 0xe04de6b1
    .word 0x7e856062

.data 0x00011000
    .word 0x02000326
    .word 0xa0377cd7
    .word 0x3e6ef688
    .word 0xdca67039
    .word 0x7adde9ea
    .word 0x1915639b
    .word 0xb74cdd4c
    .word 0x558456fd
    .word 0xf3bbd0ae
    .word 0x91f34a5f
    .word 0x302ac410
    .word 0xce623dc1
    .word 0x6c99b772
    .word 0x0ad13123
    .word 0xa908aad4
    .word 0x47402485
    .word 0xe5779e36
    .word 0x83af17e7
    .word 0x21e69198
    .word 0xc01e0b49
    .word 0x5e5584fa
    .word 0xfc8cfeab
    .word 0x9ac4785c
    .word 0x38fbf20d
    .word 0xd7336bbe
    .word 0x756ae56f
    .word 0x13a25f20
    .word 0xb1d9d8d1
    .word 0x50115282
    .word 0xee48cc33
    .word 0x8c8045e4
    .word 0x2ab7bf95
    .word 0xc8ef3946
    .word 0x6726b2f7
    .word 0x055e2ca8
    .word 0xa395a659
    .word 0x41cd200a
    .word 0xe00499bb
    .word 0x7e3c136c
    .word 0x1c738d1d
    .word 0xbaab06ce
    .word 0x58e2807f
    .word 0xf719fa30
    .word 0x955173e1
    .word 0x3388ed92
    .word 0xd1c06743
    .word 0x6ff7e0f4
    .word 0x0e2f5aa5
    .word 0xac66d456
    .word 0x4a9e4e07
    .word 0xe8d5c7b8
    .word 0x870d4169
    .word 0x2544bb1a
    .word 0xc37c34cb
    .word 0x61b3ae7c
    .word 0xffeb282d
    .word 0x9e22a1de
    .word 0x3c5a1b8f
    .word 0xda919540
    .word 0x78c90ef1
    .word 0x170088a2
    .word 0xb5380253
    .word 0x536f7c04
    .word 0xf1a6f5b5
    .word 0x8fde6f66
    .word 0x2e15e917
    .word 0xcc4d62c8
    .word 0x6a84dc79
    .word 0x08bc562a
    .word 0xa6f3cfdb
    .word 0x452b498c
    .word 0xe362c33d
    .word 0x819a3cee
    .word 0x1fd1b69f
    .word 0xbe093050
    .word 0x5c40aa01
    .word 0xfa7823b2
    .word 0x98af9d63
    .word 0x36e71714
    .word 0xd51e90c5
    .word 0x73560a76
    .word 0x118d8427
    .word 0xafc4fdd8
    .word 0x4dfc7789
    .word 0xec33f13a
    .word 0x8a6b6aeb
    .word 0x28a2e49c
    .word 0xc6da5e4d
    .word 0x6511d7fe
    .word 0x034951af
    .word 0xa180cb60
    .word 0x3fb84511
    .word 0xddefbec2
    .word 0x7c273873
    .word 0x1a5eb224
    .word 0xb8962bd5

.data 0x80002000
    .word 0x030004b9
    .word 0xa1377e6a
    .word 0x3f6ef81b
    .word 0xdda671cc
    .word 0x7bddeb7d
    .word 0x1a15652e
    .word 0xb84cdedf
    .word 0x56845890
    .word 0xf4bbd241
    .word 0x92f34bf2
    .word 0x312ac5a3
    .word 0xcf623f54
    .word 0x6d99b905
    .word 0x0bd132b6
    .word 0xaa08ac67
    .word 0x48402618

.check 0x42000 512
.check 0x80004000 384
.check 0x80003000 64
