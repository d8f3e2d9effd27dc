; -----------------------------------------------------------------------------
; dbg_step_decode.s : a STEP request inside the window of a decode trap
; -----------------------------------------------------------------------------

; TRAP_HALT is clear. BP0 stops the core in front of the ILLEGAL SU packet
; while the kernel runs. The step issues the kernel's next packet, so its
; request falls in the window of the SU packet's decode trap, and the core
; halts at the handler's first packet without issuing it. RUN enters the
; handler, which skips the packet.
.apb 0x004 0
.apb 0x040 0x8000000b

    movi r60, 0 || movi r1, handler
    csrw TVEC, r1 || movi r2, 0x0800
    movi r10, 1 || csrw VA_ADDR0, r2
    vmov.w v1, r10 || movi r3, 0x100
    vmov.w v2, r0 || vmov.w v3, r0
    vmov.w v4, r0 || vmov.w v5, r0
    movi r7, 0x40
    start_l kb_acc
    addi r7, r7, 1
    addi r7, r7, 1
    addi r7, r7, 1
    raw.s0 0x40000000
    addi r7, r7, 0x10
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v4
    vst.w [va0+192], v5
    stw r7, [r3+0]
    stw r60, [r3+4]
    stw r62, [r3+8]
    halt

handler:
    csrr r61, EPC || addi r60, r60, 1
    csrr r62, CAUSE
    addi r61, r61, 1
    csrw EPC, r61
    nop
    nop
    nop
    nop
    rti

.org 0x100
.kernel kb_acc
    loop lp0, 16, kbody, kbody_end
kbody:
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
kbody_end:
    valu.add.w v5, v5, v1
.endkernel

.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
.check 0x40800 256
.stim 29 apbr 070
.stim 31 apbr 014
.stim 33 apb 004 00000004
.stim 47 apbr 070
.stim 49 apbr 014
.stim 51 apbr 00c
.stim 53 apbr 008
.stim 55 apb 004 00000001
