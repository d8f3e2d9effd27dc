; -----------------------------------------------------------------------------
; trace_rti_drops_suspended.s : loose rti with valid clear drops a suspended kernel
; -----------------------------------------------------------------------------

; Line 2 suspends kb_long in loose mode. The handler clears ESEQ and returns
; with ESTATUS.MODE loose, which drops kb_long, so a suspended kernel must
; not be walked on as a running one. The short SYNC period puts SYNC packets
; between the RETURN and the KSTART of kb_next.
;! trace expect kernels_dropped=1
;! trace expect interrupt_entries=1
;! trace expect returns_checked=1
.apb 0xa04 24

    movi r1, 0x0400 || movi r2, 0x0004
    csrw IVEC, r1 || movi r3, 1
    csrw IRQ_ENABLE, r2 || movi r41, 0x0100
    vmov.w v1, r3 || movi r40, 0
    ibpf kb_long
    ibpf kb_next
    csrw STATUS, r3
    start_l kb_long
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
    csrr r8, STATUS
    start_l kb_next
    wait
    csrr r9, STATUS
    stw r8, [r41+0]
    stw r9, [r41+4]
    stw r40, [r41+8]
    stw r10, [r41+12]
    stw r11, [r41+16]
    halt

; line 2
.org 0x408
    csrr r10, ESEQ || addi r40, r40, 1
    csrr r11, ESTATUS
    csrw ESEQ, r0
    br line2_return

line2_return:
    nop
    nop
    nop
    rti

.org 0x100
.kernel kb_long
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
    valu.add.w v2, v1, v1
    valu.add.w v3, v1, v1
    valu.add.w v4, v1, v1
    valu.add.w v5, v1, v1
.endkernel

.org 0x140
.kernel kb_next
    valu.add.w v6, v1, v1
    nop
    valu.add.w v7, v1, v1
.endkernel

.stim 47 irq 2 1
.stim 48 irq 2 0

.check 0x10100 24
