; -----------------------------------------------------------------------------
; dma_parity_read.s : a DMA read of a VMEM byte with injected parity
; -----------------------------------------------------------------------------

;! reference dma --bad-parity 43000:43001

.apb 0x024 0x1

; a store drains into column 0 of line 0x03000 with bad parity
    movi r1, 0x2000 || movi r2, 0x3000
    csrw VA_ADDR0, r1
    csrw VA_ADDR1, r2
    nop
    vld.w v1, [va0+0]
    nop
    nop
    nop
    nop
    nop
    nop
    vst.w [va1+0], v1
    nop
    nop
    nop
    nop
    nop
    nop

; channel 0 reads the bad line and channel 1 a clean one, both to the AXI side
    movi r3, 0x3000 || movi r4, 0
    movhi r4, 0x8110 || movi r5, 64
    csrw 0x100, r3 || movi r6, 1
    csrw 0x101, r4 || movi r7, 0x2040
    csrw 0x102, r5 || movi r8, 0
    csrw 0x103, r6
    csrw 0x104, r6 || movhi r8, 0x8111
    csrw 0x109, r6
    csrw 0x110, r7
    csrw 0x111, r8
    csrw 0x112, r5
    csrw 0x113, r6
    csrw 0x114, r6
    csrw 0x119, r6
    csrw 0x10a, r6
    csrw 0x11a, r6
    nop
    nop
    halt

.data 0x42000
    .word 0x11111111, 0x22222222, 0x33333333, 0x44444444, 0x55555555, 0x66666666
    .word 0x77777777, 0x88888888, 0x99999999, 0xaaaaaaaa, 0xbbbbbbbb, 0xcccccccc
    .word 0xdddddddd, 0xeeeeeeee, 0xffffffff, 0x01010101
    .word 0x12345678, 0x23456789, 0x3456789a, 0x456789ab, 0x56789abc, 0x6789abcd
    .word 0x789abcde, 0x89abcdef, 0x9abcdef0, 0xabcdef01, 0xbcdef012, 0xcdef0123
    .word 0xdef01234, 0xef012345, 0xf0123456, 0x01234567
.check 0x81110000 64
