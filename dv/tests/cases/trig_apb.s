; -----------------------------------------------------------------------------
; trig_apb.s : an entry and a line set up through the APB window before the run
; -----------------------------------------------------------------------------

.apb 0x804 0x80000000
.apb 0x840 80
.apb 0x844 0
.apb 0x848 (kb_apb<<7)|2
.apb 0x824 1

    movi r1, 0x0400 || movi r3, 1
    csrw IVEC, r1 || vmov.w v1, r3
    movi r2, 0x0800 || movi r20, 0
    csrw VA_ADDR0, r2
    csrw STATUS, r3
    vrel

; entry 0 starts its kernel at 84, and entry 1, armed in the past, raises line 31
    movi r4, 5 || movi r5, 0
    csrw TRIG_TIME_LO1, r4
    csrw TRIG_TIME_HI1, r5
    movi r6, (kb_apb << 7) | 2
    movhi r6, 0
    csrw TRIG_DESC1, r6
    movi r7, 2
    csrw TRIG_ARM, r7
    movi r8, 90
    loop lp0, r8, spin, spin
    nop
    nop
spin:
    nop
    wait
    csrr r9, TRIG_LATE
    csrr r10, TRIG_ARMED
    stw r9, [r0+0x100]
    stw r10, [r0+0x104]
    stw r20, [r0+0x108]
    vst.w [va0+0], v2
    halt

.org 0x100
.kernel kb_apb
    valu.add.w v2, v1, v1
    nop
.endkernel

; line 31 counts the late event and clears it
.org 0x47c
    movi r21, 0x0002
    csrw TRIG_LATE, r21 || addi r20, r20, 1
    rti

.check 0x10100 16
.check 0x40800 64
