; -----------------------------------------------------------------------------
; dbg_err_read_running.s : a read of STATUS while the core runs
; -----------------------------------------------------------------------------

; expect error: APB read of a control register while the core runs is not modelled
.stim 8 apbr 008

    movi r1, 1
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    halt
