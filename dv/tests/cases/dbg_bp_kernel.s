; -----------------------------------------------------------------------------
; dbg_bp_kernel.s : kernel breakpoints and a breakpoint on the SU's held wait
; -----------------------------------------------------------------------------

; BP1 stops the SU on wait while the kernel holds it, and RUN resumes past it,
; so wait issues once the kernel ends. BP0 stops the kernel at packet 0x102 on
; two passes and is cleared at its second hit.
.apb 0x040 0x80010102
.apb 0x044 0x80000008
.stim 30 apbr 070
.stim 32 apbr 014
.stim 34 apbr 008
.stim 36 apb 004 00000009
.stim 50 apbr 070
.stim 52 apb 004 00000009
.stim 70 apbr 070
.stim 72 apbr 008
.stim 74 apb 040 00000000
.stim 76 apbr 040
.stim 78 apb 004 00000009

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vmov.w v2, r0 || vmov.w v3, r0
    vmov.w v4, r0 || vmov.w v5, r0
    movi r7, 0 || movi r10, 0x100
    start_l kb_acc
    addi r7, r7, 5
    addi r7, r7, 5
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v4
    vst.w [va0+192], v5
    stw r7, [r10+0]
    halt

.org 0x100
.kernel kb_acc
    loop lp0, 6, kbody, kbody_end
kbody:
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
kbody_end:
    valu.add.w v5, v5, v1
.endkernel

.data 0x10100
.word 0, 0
.check 0x10100 8
.check 0x40800 256
