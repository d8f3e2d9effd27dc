; -----------------------------------------------------------------------------
; cnt_err_apb_reserved.s : an APB write to a reserved word of the counter window
; -----------------------------------------------------------------------------
; expect error: APB write to a reserved word of the counter window

    movi r1, 1
    nop
    nop
    nop
    nop
    nop
    nop
    halt

.stim 4 apb 904 1
