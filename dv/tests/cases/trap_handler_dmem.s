; -----------------------------------------------------------------------------
; trap_handler_dmem.s : precise DMEM traps taken by a handler
; -----------------------------------------------------------------------------

.apb 0x004 0

    movi r60, 0 || movi r1, handler
    csrw TVEC, r1 || movi r2, 0x101
    movi r3, 0x200 || movi r4, 0
    movhi r4, 2 || movi r5, 0x44
    movi r6, 3 || movi r7, 0
    nop

; the faulting packet and the three after it are cancelled, then rerun
    ldh r10, [r2+0] || addi r7, r7, 1
    addi r7, r7, 2 || stw r5, [r3+0]
    addi r7, r7, 4
    stw r5, [r2+3]
    ldw r11, [r4-4] || addi r7, r7, 8
    ldw.pm r12, [r2], 4
    mov r13, r2
    st.x.h r5, [r3+r6]
    ld.x.w r14, [r3+r6] || addi r7, r7, 16
    stb r5, [r4+0]
    ldw r15, [r3+0]
    nop
    nop
    stw r7, [r3+4] || addi r16, r15, 0
    stw r60, [r3+8]
    halt

handler:
    csrr r50, CAUSE || addi r60, r60, 1
    csrr r51, EPC
    csrr r52, TVAL || addi r51, r51, 1
    csrw EPC, r51
    nop
    nop
    nop
    rti
.data 0x10200
.word 0, 0, 0, 0
.check 0x10200 16
