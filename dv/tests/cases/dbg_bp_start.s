; -----------------------------------------------------------------------------
; dbg_bp_start.s : breakpoints at START_PC and one of the other stream
; -----------------------------------------------------------------------------

; BP0 on packet 0 halts the core before its first packet. BP2 on the SU packet
; after start_l matches one cycle before the kernel's first packet, which BP3
; names, is next to issue, so only BP2 is reported. RUN then issues the SU
; packet past BP2, but BP3 halts both streams again before either issues.
.apb 0x040 0x80000000
.apb 0x048 0x80000006
.apb 0x04c 0x80010100
.stim 12 apbr 070
.stim 14 apbr 014
.stim 16 apb 004 00000009
.stim 40 apbr 070
.stim 42 apbr 014
.stim 44 apb 004 00000009
.stim 60 apbr 070
.stim 62 apbr 008
.stim 64 apb 004 00000009

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    vmov.w v2, r0 || movi r10, 0x100
    movi r7, 0
    nop
    start_l kb_one
    addi r7, r7, 1
    addi r7, r7, 2
    wait
    vst.w [va0+0], v2
    stw r7, [r10+0]
    halt

.org 0x100
.kernel kb_one
    valu.add.w v2, v1, v1
    nop
.endkernel

.data 0x10100
.word 0, 0
.check 0x10100 8
.check 0x40800 64
