; -----------------------------------------------------------------------------
; couple_rti_resumed_decode.s : rti ends a resumed kernel in its due cycle
; -----------------------------------------------------------------------------

; A top-level rti resumes kb_bad at its packet 0, which holds a reserved V0
; opcode. Its target is a second rti with the same ESTATUS.MODE loose and ESEQ
; valid, issued in the cycle in which that packet is due, so it ends kb_bad
; without a trap and resumes it again. The next pass of the target does not
; return, so the packet traps with ILLEGAL and halts the core, whose trap
; cause and PC the commit log compares after the halt.
;! trace expect kernel_resumes=2
;! trace expect returns_checked=2
    movi r3, 1 || movi r50, 0x2
    vmov.w v1, r3 || movi r60, land
    movi r51, ((kb_bad << 19) | (2 << 12) | 0x800 | kb_bad) & 0xffff
    movhi r51, ((kb_bad << 19) | (2 << 12) | 0x800 | kb_bad) >> 16
    ibpf kb_bad
    csrw ESTATUS, r50
    csrw EPC, r60
    csrw ESEQ, r51 || cmpi.eq p1, r0, 0
    loop lp0, 20, settle, settle
    nop
    nop
settle:
    nop
    rti

land:
    (p1) rti || cmpi.eq p1, r0, 1
    nop
    nop
    nop
    halt

.org 0x100
.kernel kb_bad
    raw.v0 0x94000000
    valu.add.w v2, v1, v1
.endkernel
