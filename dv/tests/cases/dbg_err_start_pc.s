; -----------------------------------------------------------------------------
; dbg_err_start_pc.s : a write of START_PC while the core runs
; -----------------------------------------------------------------------------

; expect error: START_PC write while the core runs is not modelled
.stim 8 apb 014 00000004

    movi r1, 1
    nop
    nop
    nop
    nop
    nop
    nop
    nop
    halt
