; -----------------------------------------------------------------------------
; trig_push_held.s : a full push waits for the kernel of an armed trigger
; -----------------------------------------------------------------------------

    movi r1, 1 || movi r2, 0x0800
    vmov.w v1, r1 || csrw VA_ADDR0, r2
    ibpf kb_drain
    trig.arm q0, 60, kb_drain
    vrel

; sixteen words fill the queue, and the seventeenth push holds until the
; triggered kernel pops
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r1
    bpush r2
    movi r3, 5
    nop
    nop
    nop
    nop
    wait
    csrr r4, BCQ_COUNT
    nop
    stw r4, [r0+0x100]
    vst.w [va0+0], v2
    halt

.org 0x100
.kernel kb_drain
    valu.add.w v2, v1, bcq
    valu.add.w v3, v1, bcq
.endkernel

.check 0x10100 8
.check 0x40800 64
