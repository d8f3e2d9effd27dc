; -----------------------------------------------------------------------------
; trap_precise_rti_boundary.s : trap taken at the end of an rti's issue cycle
; -----------------------------------------------------------------------------

; The line 3 handler holds a misaligned ldw three packets ahead of its rti, so
; the DMEM_ALIGN boundary is taken at the end of the rti's issue cycle. The
; trap cancels the rti, and the trap handler's first packet issues where the
; rti's target would have. The trap handler stores EPC, ESTATUS, STATUS and
; CAUSE for the comparison with the model.
.apb 0x004 0

    movi r1, 0x0400 || movi r2, 0x0008
    csrw IVEC, r1 || movi r4, trap_handler
    csrw IRQ_ENABLE, r2 || movi r3, 1
    csrw TVEC, r4 || movi r6, 40
    csrw STATUS, r3 || movi r7, 0
    loop lp0, r6, spin, spin
    nop
    nop
spin:
    addi r7, r7, 1
    stw r7, [r0+0x100]
    halt

.org 0x40c
    ldw r45, [r0+2]
    nop
    nop
    rti
    nop

.org 0x200
trap_handler:
    csrr r30, EPC
    csrr r31, ESTATUS || stw r30, [r0+0x104]
    csrr r32, STATUS || stw r31, [r0+0x108]
    csrr r33, CAUSE || stw r32, [r0+0x10c]
    stw r33, [r0+0x110]
    halt

.check 0x10100 24

.stim 20 irq 3 1
.stim 21 irq 3 0
