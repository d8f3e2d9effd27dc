; -----------------------------------------------------------------------------
; dbg_bp_pop.s : a kernel breakpoint on a packet held by an empty pop
; -----------------------------------------------------------------------------

; The kernel's second packet pops the empty queue and is held until the SU's
; push commits. BP1 matches it during the hold, RUN resumes past it, and it
; issues once the word arrives.
.apb 0x044 0x80010101
.stim 26 apbr 070
.stim 28 apbr 008
.stim 30 apb 004 00000009

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vmov.w v2, r0 || vmov.w v3, r0
    movi r5, 7
    start_l kb_pop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    bpush r5
    nop
    nop
    nop
    nop
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    halt

.org 0x100
.kernel kb_pop
    valu.add.w v3, v1, v1
    valu.add.w v2, v1, bcq
    nop
.endkernel

.check 0x40800 128
