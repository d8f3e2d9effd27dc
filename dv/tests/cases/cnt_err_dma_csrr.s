; -----------------------------------------------------------------------------
; cnt_err_dma_csrr.s : csrr of CNT_DMA_BEATS beside the background DMA
; -----------------------------------------------------------------------------
; expect error: csrr of CNT_DMA_BEATS while DMA channels may move beats

    movi r1, 1
    csrr r10, 0x30D
    halt
