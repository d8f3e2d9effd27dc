; -----------------------------------------------------------------------------
; bus_sub_busy.s : program of the bus test that keeps half 0 busy
; -----------------------------------------------------------------------------

; Loads of VMEM half 0 and DMEM half 0 in 15 cycles of 16, for about 16,000
; cycles, while the testbench runs the DMA in half 1 of each memory in turn
    movi r20, 0
    csrw VA_ADDR0, r20
    movi r24, 1000
    loop lp0, r24, busy, busy_end
    nop
busy:
    ldw r1, [r0+0x100] || vld.w v1, [va0+0]
    ldw r2, [r0+0x100] || vld.w v2, [va0+0]
    ldw r3, [r0+0x100] || vld.w v3, [va0+0]
    ldw r4, [r0+0x100] || vld.w v4, [va0+0]
    ldw r5, [r0+0x100] || vld.w v5, [va0+0]
    ldw r6, [r0+0x100] || vld.w v6, [va0+0]
    ldw r7, [r0+0x100] || vld.w v7, [va0+0]
    ldw r8, [r0+0x100] || vld.w v8, [va0+0]
    ldw r9, [r0+0x100] || vld.w v9, [va0+0]
    ldw r10, [r0+0x100] || vld.w v10, [va0+0]
    ldw r11, [r0+0x100] || vld.w v11, [va0+0]
    ldw r12, [r0+0x100] || vld.w v12, [va0+0]
    ldw r13, [r0+0x100] || vld.w v13, [va0+0]
    ldw r14, [r0+0x100] || vld.w v14, [va0+0]
    ldw r15, [r0+0x100] || vld.w v15, [va0+0]
busy_end:
    nop
    halt
