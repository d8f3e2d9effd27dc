; -----------------------------------------------------------------------------
; trap_precise_seq_kernel.s : kernel parity trap beside rti or start_l
; -----------------------------------------------------------------------------

.apb 0x024 1
.apb 0x004 0

    movi r1, 0x0400 || movi r2, 1
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, trap_handler
    csrw TVEC, r4 || movi r9, 0x1000
    csrw VA_ADDR2, r9 || movi r5, 0x55
    csrw ESEQ, r0 || movi r6, 0x66
    vmov.w v1, r3
    nop
    nop
    nop

; the vector at 0x1000 is written with bad parity in byte column 0
    vst.w [va2+0], v1
    ibpf kb_middle
    ibpf kb_last

; both kernels are resident before the handler starts them
    loop lp0, 15, settle, settle_end
settle:
    nop
    nop
settle_end:
    nop

; line 0 is taken in loose mode with the sequencer idle
    vrel
    csrw STATUS, r3
    csrw IRQ_SET, r2
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    wait
    csrr r8, STATUS
    halt

.org 0x100
.kernel kb_middle
    vmov.w v2, r5
    vmov.w v3, r5
    vmov.w v4, r6
    vld.w v6, [va2+0]
    vmov.w v5, r6
    vmov.w v7, r5
    vmov.w v2, r6
    vmov.w v3, r6
.endkernel

.org 0x140
.kernel kb_last
    vmov.w v2, r6
    vmov.w v3, r6
    vmov.w v4, r5
    vld.w v6, [va2+0]
.endkernel

; rti in the cycle of the kernel's faulting load, after a tight start
.org 0x400
    csrr r10, EPC
    csrr r11, ESTATUS || movi r60, loose_start
    start_l kb_middle
    nop
    nop
    nop
    nop
    rti
    nop
    nop
    nop

; the same after a loose start
loose_start:
    csrw EPC, r10 || movi r60, last_alone
    csrw ESTATUS, r11
    start_l kb_middle
    nop
    nop
    nop
    nop
    rti
    nop
    nop
    nop

; kernel whose last packet faults, with nothing behind it
last_alone:
    movi r60, last_startl
    start_l kb_last
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    nop

; start_l held behind a kernel whose last packet faults
last_startl:
    movi r60, leave
    start_l kb_last
    start_l kb_middle
    nop
    nop
    nop

leave:
    csrw EPC, r10
    csrw ESTATUS, r11
    nop
    nop
    nop
    rti

trap_handler:
    csrr r30, ESTATUS
    csrr r31, STATUS
    csrr r32, EPC
    csrr r33, CAUSE
    csrr r34, ESEQ
    csrw EPC, r60
    nop
    nop
    nop
    nop
    rti

