; -----------------------------------------------------------------------------
; couple_rti_resume_copy_issue.s : rti beside a resume packet after its copy
; -----------------------------------------------------------------------------

; Line 0 suspends kb_run at its fourth packet. The handler prefetches four
; other kernels, so kb_run leaves the resident table as the oldest entry, and
; resumes it in loose mode, so the sequencer waits for a copy. With no rti to
; end it, the model issues the resume packet in cycle 59, 14 cycles after the
; handler's rti (G + 5 for a last read in G). The interrupted program's own
; tight rti issues in cycle 59, so the resume packet, a store, issues beside
; it and completes, and no later packet of kb_run issues.
;! trace expect interrupt_entries=1
;! trace expect kernel_resumes=1
;! trace expect kernels_ended=1
;! trace expect returns_checked=2
;! trace expect returns_beside_kernel=1
    movi r1, 0x0400 || movi r2, 0x0001
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r4, 0x0500
    csrw VA_ADDR1, r4 || movi r5, 0x0123
    vmov.w v1, r3 || movi r50, 0x2
    vmov.w v2, r5 || movi r60, cont
    vmov.w v4, r5 || movi r61, after
    movi r41, 0x0100 || movi r7, 0x0400
    csrw VA_ADDR0, r7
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
    nop
    nop
    nop
    nop
    nop
    nop
    rti

after:
    csrr r8, STATUS
    csrr r9, BCQ_COUNT
    wait
    vst.w [va0+0], v2
    vst.w [va0+64], v4
    stw r8, [r41+0]
    stw r9, [r41+4]
    stw r10, [r41+8]
    stw r11, [r41+12]
    halt

; four prefetches push kb_run, the oldest, out of the resident table
.org 0x400
    csrr r10, ESEQ
    csrr r11, CAUSE
    ibpf kb_a
    ibpf kb_b
    ibpf kb_c
    ibpf kb_d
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

.check 0x10100 16
.check 0x40400 128
.check 0x40500 128

.stim 27 irq 0 1
.stim 28 irq 0 0
