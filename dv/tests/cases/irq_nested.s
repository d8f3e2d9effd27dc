; -----------------------------------------------------------------------------
; irq_nested.s : a higher-priority line preempts a handler that saved its state
; -----------------------------------------------------------------------------

    movi r1, 0x0400 || movi r2, 0x0042
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r41, 0x0100
    csrw STATUS, r3 || movi r5, 0x0800
    vmov.w v1, r3 || vmov.w v2, r0
    vmov.w v3, r0 || vmov.w v4, r0
    vmov.w v5, r0 || csrw VA_ADDR0, r5
    start_l kb_count
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v5
    halt

.org 0x100
.kernel kb_count
    loop lp0, 12, body, body_end
body:
    valu.add.w v2, v2, v1
    valu.add.w v3, v3, v1
    valu.add.w v4, v4, v1
body_end:
    valu.add.w v5, v5, v1
.endkernel

; line 1 records its entry state
.org 0x404
    csrr r20, EPC
    csrr r21, ESTATUS
    csrr r22, ESEQ
    br inner

; line 6 saves its state, enables nesting and spins
.org 0x418
    csrr r10, EPC
    csrr r11, ESTATUS
    csrr r12, ESEQ
    br outer

outer:
    csrw STATUS, r3 || movi r13, 0
    movi r14, 20
    loop lp1, r14, spin, spin
    nop
    nop
spin:
    addi r13, r13, 1
    csrw STATUS, r0
    nop
    nop
    nop
    csrw EPC, r10
    csrw ESTATUS, r11
    csrw ESEQ, r12
    stw r10, [r41+0]
    stw r11, [r41+4]
    stw r12, [r41+8]
    stw r13, [r41+12]
    rti

inner:
    stw r20, [r41+16]
    stw r21, [r41+20]
    stw r22, [r41+24]
    rti

.stim 20 irq 6 1
.stim 21 irq 6 0
.stim 36 irq 1 1
.stim 37 irq 1 0

.check 0x10100 32
.check 0x40800 128
