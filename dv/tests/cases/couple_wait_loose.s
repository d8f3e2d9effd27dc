; -----------------------------------------------------------------------------
; couple_wait_loose.s : wait joins a kernel in loose mode
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0800
    csrw VA_ADDR0, r1 || movi r3, 0x0055
    csrw VA_ADDR1, r2 || vmov.w v1, r3
    ibpf kb_load
    ibpf kb_tail
    movi r4, 0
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

; the last packet loads, so wait follows it by the load latency
    start_l kb_load
    addi r4, r4, 1
    wait

; the last packets carry no vector slot, so the sequencer going idle decides
    start_l kb_tail
    wait
    vst.w [va1+64], v5
    csrr r5, STATUS
    nop
    stw r5, [r0+0x20]
    halt

.org 0x200
.kernel kb_load
    vst.w [va1+0], v1
    nop
    nop
    nop
    vld.w v5, [va1+0]
.endkernel

.kernel kb_tail
    valu.add.w v5, v5, v1
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
.endkernel

.check 0x10020 8
.check 0x40800 128
