; -----------------------------------------------------------------------------
; dbg_bp_refill.s : a kernel breakpoint on the resume packet of an evicted kernel
; -----------------------------------------------------------------------------

; Line 8 suspends the kernel, and its handler prefetches four other kernels,
; which evict it from the resident table. BP0 is written during the handler
; and names the resume packet, which matches once the kernel has been copied
; again after rti. RUN passes the breakpoint and the kernel runs to its end.

    movi r1, 0x0400 || movi r2, 0x0100
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r5, 0x0800
    csrw STATUS, r3 || vmov.w v1, r3
    csrw VA_ADDR0, r5 || vmov.w v2, r0
    vmov.w v3, r0 || vmov.w v4, r0
    vmov.w v5, r0 || movi r6, 0x100
    movi r40, 0
    start_l kb_main
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v4
    vst.w [va0+192], v5
    stw r40, [r6+0]
    halt

.org 0x100
.kernel kb_main
    loop lp0, 10, body, body_end
body:
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
body_end:
    valu.add.w v5, v5, v1
.endkernel

; four other kernels take every entry of the resident table
.org 0x120
.kernel kb_1
    nop
.endkernel
.kernel kb_2
    nop
.endkernel
.kernel kb_3
    nop
.endkernel
.kernel kb_4
    nop
.endkernel

.org 0x420
    br handler

handler:
    ibpf kb_1
    ibpf kb_2
    ibpf kb_3
    ibpf kb_4
    movi r10, 12
    loop lp1, r10, spin, spin
    nop
    nop
spin:
    nop
    addi r40, r40, 1
    rti

.stim 30 irq 8 1
.stim 31 irq 8 0

.data 0x10100
.word 0, 0
.check 0x10100 8
.check 0x40800 256
.stim 40 apb 040 80010102
.stim 78 apbr 070
.stim 80 apbr 014
.stim 82 apbr 008
.stim 84 apb 040 00000000
.stim 86 apb 004 00000009
