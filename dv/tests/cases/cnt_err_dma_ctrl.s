; -----------------------------------------------------------------------------
; cnt_err_dma_ctrl.s : a CNT_CTRL write while a program DMA channel may run
; -----------------------------------------------------------------------------
;! background off
; expect error: CNT_DMA_BEATS is not fixed without the background DMA

    movi r1, 0x1000
    movhi r1, 0x8000
    csrw 0x100, r1
    movi r1, 0x2000
    csrw 0x101, r1
    movi r1, 0x40
    csrw 0x102, r1
    movi r1, 1
    csrw 0x103, r1
    csrw 0x104, r1
    movi r1, 0x4
    csrw 0x109, r1
    movi r1, 1
    csrw 0x10A, r1
    csrw 0x300, r1
    halt

.data 0x80001000
    .word 1
    .word 2
    .word 3
    .word 4
    .word 5
    .word 6
    .word 7
    .word 8
    .word 9
    .word 10
    .word 11
    .word 12
    .word 13
    .word 14
    .word 15
    .word 16
