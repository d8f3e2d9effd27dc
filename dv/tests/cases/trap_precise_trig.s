; -----------------------------------------------------------------------------
; trap_precise_trig.s : ESTATUS at trap boundaries around a trigger start
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r1, 1 || movi r2, trap
    vmov.w v1, r1 || csrw TVEC, r2
    movi r3, 0x0101 || movi r20, 0
    ibpf kb_due
    vrel
    trig.arm q0, 34, kb_due
    trig.arm q1, 72, kb_due
    movi r6, 20 || movi r21, 0x0110
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    nop

; the first load's trap boundary is the end of D + 1, so the start is cancelled;
; the second's is the end of D + 2, after the first packet has issued (the loads
; issue in cycles 34 and 73)
fault0:
    ldw r7, [r3+0]
    movi r6, 20
    loop lp0, r6, spin2, spin2
    nop
    nop
spin2:
    nop
fault1:
    ldw r8, [r3+0]
    movi r6, 20
    loop lp0, r6, spin3, spin3
    nop
    nop
spin3:
    nop
    wait
    csrr r9, TRIG_LATE
    nop
    stw r9, [r0+0x100]
    stw r20, [r0+0x104]
    halt

.org 0x100
.kernel kb_due
    valu.add.w v2, v1, v1
    nop
.endkernel

trap:
    csrr r10, EPC || addi r20, r20, 1
    csrr r11, ESTATUS || addi r10, r10, 1
    csrw EPC, r10
    csrr r12, STATUS || stw r11, [r21+0]
    stw r12, [r21+4]
    addi r21, r21, 8
    rti

.check 0x10100 0x20
