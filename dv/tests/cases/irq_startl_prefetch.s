; -----------------------------------------------------------------------------
; irq_startl_prefetch.s : an interrupt while start_l waits for its prefetch
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0020
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || vmov.w v1, r3
    csrw STATUS, r3 || movi r5, 0x0800
    csrw VA_ADDR0, r5
    start_l kb_big
    wait
    vst.w [va0+0], v2
    halt

; the handler runs from another IMEM block than the kernel's copy
.org 0x100
.kernel kb_big
    valu.add.w v2, v1, v1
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
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    valu.add.w v3, v1, v1
.endkernel

.org 0x414
    csrr r10, EPC
    nop
    stw r10, [r0+0x100]
    rti

.stim 14 irq 5 1
.stim 15 irq 5 0

.check 0x10100 8
.check 0x40800 64
