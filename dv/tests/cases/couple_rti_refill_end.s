; -----------------------------------------------------------------------------
; couple_rti_refill_end.s : rti ends a resumed kernel before its request
; -----------------------------------------------------------------------------

; Line 0 suspends kb_run at its fourth packet. The handler prefetches kb_a to
; kb_d, so kb_run leaves the resident table as the oldest entry, and then four
; long kernels that keep the queue full. Its rti in cycle 51 resumes kb_run in
; loose mode, so kb_run waits for its copy from 52, and the interrupted
; program's tight rti ends it in 59. The model accepts no request for kb_run
; before 74, so none is made. No packet of kb_run issues after the
; suspension, and CNT_HOLD_REFILL reads 8 (52 to 59) by csrr and at the halt.
; Once every copy has landed, CNT_HOLD_START rises by 0 across start_l kb_e,
; which is resident, and by 11 across start_l kb_run, which needs a copy.
;! trace expect interrupt_entries==1
;! trace expect kernel_resumes==1
;! trace expect kernels_ended==1
;! trace expect returns_checked==2
;! trace expect start_l_starts==3
    movi r1, 0x0400 || movi r2, 0x0001
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, 0x0500
    csrw VA_ADDR1, r4 || movi r5, 0x0123
    vmov.w v1, r3 || movi r50, 0x2
    vmov.w v2, r5 || movi r60, cont
    vmov.w v4, r5 || movi r61, after
    movi r41, 0x0100 || movi r7, 0x0400
    csrw VA_ADDR0, r7 || movi r8, 0x0700
    ibpf kb_run
    csrw STATUS, r3
    start_l kb_run
spin:
    br spin

; loose mode with IE clear, kb_run waiting for its copy
cont:
    csrw ESTATUS, r0
    csrw EPC, r61
    nop
    nop
    nop
    rti

; resident table after the last copy, seen in the start_l holds
after:
    csrr r12, 0x30b
    loop lp0, 40, idle, idle_end
    nop
    nop
idle:
    nop
idle_end:
    nop
    csrr r13, 0x307
    start_l kb_e
    csrr r14, 0x307
    wait
    csrw VA_ADDR1, r8
    start_l kb_run
    csrr r15, 0x307
    wait
    csrr r16, 0x30b
    vst.w [va0+0], v2
    vst.w [va0+64], v4
    sub r15, r15, r14
    sub r14, r14, r13
    stw r10, [r41+0]
    stw r11, [r41+4]
    stw r12, [r41+8]
    stw r14, [r41+12]
    stw r15, [r41+16]
    stw r16, [r41+20]
    halt

; kb_a to kb_d push kb_run, the oldest, out of the resident table, and the
; four long prefetches behind them fill the queue past the rti
.org 0x400
    csrr r10, ESEQ
    csrr r11, CAUSE
    ibpf kb_a
    ibpf kb_b
    ibpf kb_c
    ibpf kb_d
    nop
    nop
    ibpf kb_e
    ibpf kb_f
    ibpf kb_g
    ibpf kb_h
    csrw ESTATUS, r50
    csrw EPC, r60
    nop
    nop
    nop
    nop
    rti

.org 0x600
.kernel kb_run
    valu.add.w v3, v1, v1
    nop
    nop
    vst.w [va1]+, v1
    valu.add.w v4, v1, v1
    valu.add.w v2, v1, v1
    vst.w [va1]+, v1
    nop
.endkernel

.org 0x640
.kernel kb_a
    valu.add.w v5, v1, v1
.endkernel
.kernel kb_b
    valu.add.w v6, v1, v1
.endkernel
.kernel kb_c
    valu.add.w v7, v1, v1
.endkernel
.kernel kb_d
    valu.add.w v8, v1, v1
.endkernel

.org 0x650
.kernel kb_f
    valu.add.w v10, v1, v1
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
    nop
    nop
    nop
    nop
    nop
.endkernel
.kernel kb_g
    valu.add.w v11, v1, v1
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
    nop
    nop
    nop
    nop
    nop
.endkernel

.org 0x690
.kernel kb_h
    valu.add.w v12, v1, v1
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
    nop
    nop
    nop
    nop
    nop
.endkernel
.kernel kb_e
    valu.add.w v9, v1, v1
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
    nop
.endkernel

.check 0x10100 32
.check 0x40400 128
.check 0x40500 128
.check 0x40700 128

.stim 27 irq 0 1
.stim 28 irq 0 0
