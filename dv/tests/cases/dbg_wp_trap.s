; -----------------------------------------------------------------------------
; dbg_wp_trap.s : watched accesses that trap or are cancelled raise no request
; -----------------------------------------------------------------------------

; TRAP_HALT is clear. WP0 watches DMEM 0x100 to 0x1ff and WP1 vector loads of
; VMEM 0x800 to 0x83f. A misaligned load, a load outside the DMEM, a vector
; load with bad parity and the watched loads that their kills cancel all raise
; nothing, and the last load of the program halts the core.
.apb 0x004 0
.apb 0x024 0x1
.apb 0x050 0x100
.apb 0x054 0x1ff
.apb 0x058 0x3
.apb 0x060 0x800
.apb 0x064 0x83f
.apb 0x068 0x5
.stim 20 apb 024 0
.stim 120 apbr 070
.stim 122 apbr 014
.stim 124 apb 004 00000001

    movi r60, 0 || movi r1, handler
    csrw TVEC, r1 || movi r2, 0x100
    movi r3, 0x0800 || movi r4, 5
    csrw VA_ADDR1, r3 || vmov.w v1, r4
    movi r5, 0x0100
    movhi r5, 1
    nop
    nop
    vst.w [va1+0], v1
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
    ldw r10, [r2+2]
    ldw r13, [r2+4]
    ldw r11, [r5+0]
    ldw r13, [r2+4]
    vld.w v2, [va1+0]
    ldw r12, [r2+4]
    nop
    nop
    ldw r14, [r2+8]
    nop
    nop
    nop
    nop
    stw r60, [r2+256]
    halt

; the packet after the faulting one is skipped too
handler:
    csrr r61, EPC || addi r60, r60, 1
    addi r61, r61, 2
    csrw EPC, r61
    nop
    nop
    nop
    nop
    rti

.data 0x10100
.word 0x11111111, 0x22222222, 0x33333333, 0x44444444

.data 0x10200
.word 0, 0
.check 0x10200 8
