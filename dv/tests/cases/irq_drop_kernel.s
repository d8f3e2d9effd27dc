; -----------------------------------------------------------------------------
; irq_drop_kernel.s : rti to loose mode with ESEQ cleared drops the kernel
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0010
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || vmov.w v1, r3
    csrw STATUS, r3 || movi r5, 0x0800
    csrw VA_ADDR0, r5 || vmov.w v2, r0
    start_l kb_long
    wait
    csrr r6, STATUS
    nop
    stw r6, [r0+0x100]
    vst.w [va0+0], v2
    halt

.org 0x100
.kernel kb_long
    loop lp0, 20, body, body_end
body:
    valu.add.w v2, v2, v1
    nop
    nop
body_end:
    nop
.endkernel

; line 4 clears the suspended kernel's valid bit before rti
.org 0x410
    csrr r10, STATUS
    csrw ESEQ, r0
    nop
    nop
    nop
    nop
    stw r10, [r0+0x104]
    rti

.stim 30 irq 4 1
.stim 31 irq 4 0

.check 0x10100 8
.check 0x40800 64
