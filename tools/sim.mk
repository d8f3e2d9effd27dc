# -----------------------------------------------------------------------------
# sim.mk : simulator command lines of the system testbench
# -----------------------------------------------------------------------------

# $(1) sources and file lists, $(2) build folder
TB_MAIN_ELAB = poppy elab --timescale 1ns/1ps --cache $(2)/cache --top tb_top $(1)
TB_MAIN_RUN  = poppy sim --timescale 1ns/1ps --cache $(2)/cache --top tb_top $(1)
