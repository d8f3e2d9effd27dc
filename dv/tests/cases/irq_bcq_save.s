; -----------------------------------------------------------------------------
; irq_bcq_save.s : a handler saves, empties, uses and refills the queue
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0004
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r5, 0x0800
    csrw STATUS, r3 || vmov.w v1, r3
    csrw VA_ADDR0, r5 || movi r6, 0x11
    movi r7, 0x22 || movi r8, 0x33
    bpush r6
    bpush r7
    bpush r8
    bpush r6
    bpush r7
    bpush r8
    bpush r6
    bpush r7
    start_l kb_drain
    wait
    csrr r9, BCQ_COUNT
    nop
    stw r9, [r0+0x100]
    halt

.org 0x100
.kernel kb_drain
    loop lp0, 8, body, body_end
body:
    valu.add.w v10, v1, bcq
    nop
    nop
    nop
body_end:
    vst.w [va0]+, v10
.endkernel

; line 2 moves the queue to DMEM, broadcasts its own words, then restores it
.org 0x408
    br handler

handler:
    csrr r20, BCQ_COUNT || movi r21, 0x0180
    movi r23, 0x0180 || movi r30, 0x0101
    movi r31, 0x0202 || movi r32, 0x0c00
    csrw VA_ADDR1, r32
    stw r20, [r0+0x104]
    loop lp0, r20, save, save_end
    nop
    nop
save:
    csrr r22, BCQ_DATA
save_end:
    stw r22, [r21+0] || addi r21, r21, 4

    bpush r30
    bpush r31
    nop
    nop
    nop
    nop
    valu.add.w v20, v1, bcq
    valu.add.w v21, v1, bcq
    wait
    vst.w [va1+0], v20
    vst.w [va1+64], v21

    loop lp0, r20, load, load_end
    nop
    nop
load:
    ldw r22, [r23+0] || addi r23, r23, 4
    nop
    nop
load_end:
    csrw BCQ_DATA, r22
    nop
    nop
    nop
    nop
    rti

.stim 30 irq 2 1
.stim 31 irq 2 0

.check 0x10100 8
.check 0x10180 32
.check 0x40800 512
.check 0x40c00 128
