; -----------------------------------------------------------------------------
; bus_sub_busy.s : program of the bus test that keeps VMEM half 0 busy
; -----------------------------------------------------------------------------

; Fifteen loads of VMEM half 0 and one free cycle in every 16, for about
; 9,600 cycles, while the testbench runs the DMA in half 1
    movi r1, 0
    csrw VA_ADDR0, r1
    movi r24, 600
    loop lp0, r24, busy, busy_end
    nop
busy:
    vld.w v1, [va0+0]
    vld.w v2, [va0+0]
    vld.w v3, [va0+0]
    vld.w v4, [va0+0]
    vld.w v5, [va0+0]
    vld.w v6, [va0+0]
    vld.w v7, [va0+0]
    vld.w v8, [va0+0]
    vld.w v9, [va0+0]
    vld.w v10, [va0+0]
    vld.w v11, [va0+0]
    vld.w v12, [va0+0]
    vld.w v13, [va0+0]
    vld.w v14, [va0+0]
    vld.w v15, [va0+0]
busy_end:
    nop
    halt
