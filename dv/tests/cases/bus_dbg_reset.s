; -----------------------------------------------------------------------------
; bus_dbg_reset.s : program of the bus test that resets a triggered kernel
; -----------------------------------------------------------------------------

; The testbench arms entry 0 through APB for kb_long, which runs for about
; 240 cycles while the SU spins
    ibpf kb_long
    vrel
spin:
    br spin

.org 0x100
.kernel kb_long
    loop lp0, 60, kbody, kbody_end
    nop
    nop
kbody:
    nop
    nop
    nop
kbody_end:
    nop
.endkernel
