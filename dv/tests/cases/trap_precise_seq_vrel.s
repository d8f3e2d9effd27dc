; -----------------------------------------------------------------------------
; trap_precise_seq_vrel.s : vrel cancelled by a DMEM_ALIGN trap
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r4, trap_handler || movi r42, 0x3000
    csrw TVEC, r4 || movi r3, 1
    csrw STATUS, r3 || movi r60, vrel_next
    csrw ESEQ, r0

; vrel in the trapping packet
    vrel || ldw r50, [r42+2]
    nop
    nop
    nop

; vrel one and two packets after it
vrel_next:
    csrr r20, STATUS || movi r60, vrel_later
    ldw r51, [r42+2]
    vrel
    nop
    nop

vrel_later:
    csrr r21, STATUS || movi r60, done
    ldw r52, [r42+2]
    nop
    vrel
    nop

done:
    csrr r22, STATUS
    halt

.org 0x400
trap_handler:
    csrr r30, ESTATUS
    csrr r31, STATUS
    csrr r32, ESEQ
    csrr r33, CAUSE
    csrw EPC, r60
    nop
    nop
    nop
    nop
    rti
