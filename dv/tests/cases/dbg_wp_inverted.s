; -----------------------------------------------------------------------------
; dbg_wp_inverted.s : watchpoints whose LO lies above HI match no access
; -----------------------------------------------------------------------------

; WP0 has LO 0x10c and HI 0x100 over the SU's DMEM loads and stores, and WP1
; LO 0x840 and HI 0x800 over vector loads and stores of both streams. Neither
; may halt the core. A write of WP1's HI to 0x8c0 during the run then makes the
; final vector store match.
.apb 0x050 0x10c
.apb 0x054 0x100
.apb 0x058 0x3
.apb 0x060 0x840
.apb 0x064 0x800
.apb 0x068 0x7
.stim 50 apb 064 000008c0

    movi r1, 0x0800 || movi r2, 0x100
    csrw VA_ADDR0, r1 || movi r3, 5
    vmov.w v1, r3 || movi r4, 0x2a
    stw r4, [r2+0]
    stb r4, [r2+0x0c]
    sth r4, [r2+0x10]
    ldw r5, [r2+4]
    ldw r6, [r2+8]
    vst.w [va0+0], v1
    vst.w [va0+0x40], v1
    nop
    nop
    nop
    nop
    vld.w v2, [va0+0]
    vld.w v3, [va0+0x3f]
    start_l kb_touch
    wait
    addi r5, r5, 1
    stw r5, [r2+0x14]
    stw r6, [r2+0x18]
    loop lp0, 20, spin, spin
    nop
    nop
spin:
    nop
    vst.w [va0+0xc0], v2
    vst.w [va0+0x100], v3
    nop
    nop
    nop
    nop
    nop
    halt

.org 0x100
.kernel kb_touch
    vld.w v4, [va0+0x20]
    vst.w [va0+0x80], v1
    nop
    nop
    nop
    nop
    vst.w [va0+0x140], v4
.endkernel

.data 0x10100
.word 0x11111111, 0x22222222, 0x33333333, 0x44444444, 0x55555555, 0, 0, 0
.check 0x10100 32
.check 0x40800 384
.stim 80 apbr 070
.stim 82 apbr 014
.stim 84 apb 004 00000009
