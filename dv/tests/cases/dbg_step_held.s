; -----------------------------------------------------------------------------
; dbg_step_held.s : a step that both streams hold until a HALT ends it
; -----------------------------------------------------------------------------

; The queue fills with no kernel running while entry 0 is armed, so the 17th
; push holds the SU and the idle sequencer has nothing to issue. HALT stops the
; core on that push, STEP issues nothing, and a HALT ends the step. After RUN
; the trigger starts the kernel, which drains the queue.
.stim 60 apb 004 0000000a
.stim 72 apbr 014
.stim 74 apbr 070
.stim 76 apb 004 0000000c
.stim 102 apbr 070
.stim 104 apb 004 0000000a
.stim 116 apbr 008
.stim 118 apbr 070
.stim 120 apbr 014
.stim 122 apb 004 00000009

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    movi r10, 0x100
    ibpf kb_drain
    movi r3, 3 || movi r11, 2
    vrel
    trig.arm q0, 300, kb_drain
    bpush r3
    bpush r11
    bpush r3
    bpush r11
    bpush r3
    bpush r11
    bpush r3
    bpush r11
    bpush r3
    bpush r11
    bpush r3
    bpush r11
    bpush r3
    bpush r11
    bpush r3
    bpush r11
    bpush r1
    movi r4, 7
    wait
    csrr r7, TRIG_LATE
    csrr r8, BCQ_COUNT
    stw r4, [r10+0]
    stw r7, [r10+4]
    stw r8, [r10+8]
    vst.w [va0+0], v2
    vst.w [va0+64], v3
    vst.w [va0+128], v4
    vst.w [va0+192], v5
    vst.w [va0+256], v6
    halt

.org 0x100
.kernel kb_drain
    loop lp0, 4, body, body_end
body:
    valu.add.w v2, v1, bcq
    valu.add.w v3, v1, bcq
    valu.add.w v4, v1, bcq
body_end:
    valu.add.w v5, v1, bcq
    valu.add.w v6, v1, bcq
.endkernel

.data 0x10100
.word 0, 0, 0, 0
.check 0x10100 16
.check 0x40800 320
