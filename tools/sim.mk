# -----------------------------------------------------------------------------
# sim.mk : simulator command lines of the system testbench
# -----------------------------------------------------------------------------

# Many tests run side by side, one make job each, so every run takes a single
# simulation thread and a single build thread. With --threads alone a run
# still ran seven more threads and often spent more CPU time than with
# both options. The elaboration takes the same options because the cache
# keeps a separate image for each setting.
TB_THREAD_OPTIONS ?= --threads 1 --build-threads 1

# $(1) sources and file lists, $(2) build folder
TB_MAIN_ELAB = poppy elab --timescale 1ns/1ps $(TB_THREAD_OPTIONS) --cache $(2)/cache \
  --top tb_top $(1)
TB_MAIN_RUN  = poppy sim --timescale 1ns/1ps $(TB_THREAD_OPTIONS) --cache $(2)/cache \
  --top tb_top $(1)
