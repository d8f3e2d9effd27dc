# -----------------------------------------------------------------------------
# sim.mk : simulator command lines of the system testbench
# -----------------------------------------------------------------------------

# Many tests run side by side, one make job each, so every run simulates on
# one thread. The default of several threads spent about three times the CPU
# time of one thread on a program test. The elaboration takes the same option
# because the cache keeps a separate image for each thread count.
TB_SIM_THREADS ?= 1

# $(1) sources and file lists, $(2) build folder
TB_MAIN_ELAB = poppy elab --timescale 1ns/1ps --threads $(TB_SIM_THREADS) --cache $(2)/cache \
  --top tb_top $(1)
TB_MAIN_RUN  = poppy sim --timescale 1ns/1ps --threads $(TB_SIM_THREADS) --cache $(2)/cache \
  --top tb_top $(1)
