; -----------------------------------------------------------------------------
; dbg_bp_two.s : an SU and a kernel breakpoint next to issue in one cycle
; -----------------------------------------------------------------------------

; the kernel's first packet and the SU packet two after start_l are both next
; to issue in one cycle, so DBG_CAUSE holds BP0 and BP2, and RUN resumes both
.apb 0x040 0x80000007
.apb 0x048 0x80010100
.stim 24 apbr 070
.stim 26 apbr 014
.stim 28 apbr 008
.stim 30 apb 004 00000009

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vmov.w v2, r0 || vmov.w v3, r0
    movi r7, 0 || movi r10, 0x100
    nop
    start_l kb_pair
    addi r7, r7, 1
    addi r7, r7, 2
    addi r7, r7, 4
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    stw r7, [r10+0]
    halt

.org 0x100
.kernel kb_pair
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    nop
.endkernel

.data 0x10100
.word 0, 0
.check 0x10100 8
.check 0x40800 128
