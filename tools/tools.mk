# -----------------------------------------------------------------------------
# tools.mk
# Command lines of the synthesis tool and the simulator
# -----------------------------------------------------------------------------

TOOL_COMMANDS += gatesyn poppy

# -----------------------------------------------------------------------------
# Elaboration check
# -----------------------------------------------------------------------------

# $(1) top module, $(2) file list. The chip rules refuse latches, loops and
# undriven or multiply driven nets. The macro models are read as trusted
# sources and their cells, with any clock gate, are kept as black boxes.
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches \
  $(addprefix --ours ,$(MACRO_MODELS)) \
  $(addprefix --blackbox ,$(MACRO_CELLS) $(CLOCK_GATE_MODULES)) \
  -F $(2)

# -----------------------------------------------------------------------------
# Unit testbenches
# -----------------------------------------------------------------------------

# $(1) top module, $(2) sources, $(3) seed, $(4) plusargs. Unit benches run
# side by side as the system testbench does, with the same thread options.
UNIT_THREAD_OPTIONS ?= --threads 1 --build-threads 1
UNIT_ELAB_CMD = poppy elab --timescale 1ns/1ps $(UNIT_THREAD_OPTIONS) --top $(1) $(2)
UNIT_SIM_CMD  = poppy sim --timescale 1ns/1ps $(UNIT_THREAD_OPTIONS) --seed $(3) --top $(1) $(2) $(4)
