# -----------------------------------------------------------------------------
# unit.mk
# Unit tests of the debug unit
# -----------------------------------------------------------------------------

DBG_TB_DIR    := dv/unit/dbg
DBG_BUILD_DIR  = $(BUILD_DIR)/unit/dbg
DBG_SEEDS     := 1 2 3
DBG_CYCLES    ?= 20000

DBG_SIM_TESTS := $(addprefix unit_dbg_s,$(DBG_SEEDS))
DBG_VL_TESTS  := unit_dbg_vl

TESTS += $(DBG_SIM_TESTS) $(DBG_VL_TESTS)

DBG_FILES = $(RTL_DIR)/pkg/mvd_pkg.sv $(RTL_DIR)/sys/mvd_dbg.sv $(DBG_TB_DIR)/tb_dbg.sv

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

$(addprefix test-,$(DBG_SIM_TESTS)): test-unit_dbg_s%:
	@dir=$(DBG_BUILD_DIR)/s$*; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(call UNIT_ELAB_CMD,tb_dbg,$(DBG_FILES)) > $$dir/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $(call UNIT_SIM_CMD,tb_dbg,$(DBG_FILES),$*,+cycles=$(DBG_CYCLES)) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_dbg_s$*,$$log)

# -----------------------------------------------------------------------------
# Verilator
# -----------------------------------------------------------------------------

# The testbench uses blocking reference updates in clocked blocks, which -Wall
# flags, so the warnings are reported and not fatal here
DBG_VERILATOR := verilator --binary --timing --assert --x-assign unique --x-initial unique \
  --timescale 1ns/1ps -j $(JOBS) -Wno-fatal $(VL_COVERAGE) lint/verilator.vlt

test-unit_dbg_vl:
	@dir=$(DBG_BUILD_DIR)/vl; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(DBG_VERILATOR) --Mdir $$dir/obj --top-module tb_dbg $(DBG_FILES) \
	  > $$dir/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $$dir/obj/Vtb_dbg +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    +cycles=$(DBG_CYCLES) $(call COVERAGE_FILE,unit_dbg_vl) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_dbg_vl,$$log)
