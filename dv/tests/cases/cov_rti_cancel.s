; An interrupt suspends a running kernel, and a parity trap of the handler's
; vector load cancels the rti issued in the next packet, so the kernel stays
; suspended when the trap halts the core

.apb 0x024 1

    movi r1, 0x0400 || movi r2, 0x0010
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, 0x1000
    csrw STATUS, r3 || movi r5, 0x0800
    vmov.w v1, r3 || vmov.w v2, r0
    vmov.w v5, r3 || vmov.w v3, r0
    vmov.w v4, r0 || movi r7, 0
    csrw VA_ADDR0, r5
    csrw VA_ADDR2, r4

; byte column 0 of 0x1000 is written with bad parity
    vst.4.w [va2+0], v1
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    start_l kb_count
    addi r7, r7, 1
    wait
    halt

.org 0x100
.kernel kb_count
    loop lp0, 10, body, body_end
body:
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
body_end:
    valu.add.w v5, v5, v1
.endkernel

.org 0x410
    vld.w v6, [va2+0]
    rti
    nop
    nop
    nop
    nop

.stim 70 irq 4 1
.stim 71 irq 4 0

.data 0x41000
    .word 0x41424344, 0x45464748, 0x494a4b4c, 0x4d4e4f50, 0x51525354, 0x55565758, 0x595a5b5c, 0x5d5e5f60
    .word 0x61626364, 0x65666768, 0x696a6b6c, 0x6d6e6f70, 0x71727374, 0x75767778, 0x797a7b7c, 0x7d7e7f80
.data 0x10100
    .word 0, 0
.check 0x10100 8
