# -----------------------------------------------------------------------------
# unit.mk
# Unit tests of the RAM wrappers and FIFO
# -----------------------------------------------------------------------------

UNIT_BENCHES   := ram_sp ram_sp_be ram_sp_mask ram_1r1w fifo
UNIT_BUILD_DIR  = $(BUILD_DIR)/unit
UNIT_TB_DIR    := dv/unit/ram

UNIT_SIM_TESTS := $(addprefix unit_,$(UNIT_BENCHES))
UNIT_VL_TESTS  := $(addsuffix _vl,$(UNIT_SIM_TESTS))

TESTS += $(UNIT_SIM_TESTS) $(UNIT_VL_TESTS)

UNIT_RTL = $(RTL_DIR)/common/mvd_ram_pkg.sv $(filter-out %_pkg.sv,$(wildcard $(RTL_DIR)/common/mvd_ram_*.sv)) \
  $(RTL_DIR)/common/mvd_fifo.sv

unit_tb_files = $(UNIT_TB_DIR)/$(1)_check.sv $(UNIT_TB_DIR)/tb_$(1).sv

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

$(addprefix test-,$(UNIT_SIM_TESTS)): test-unit_%:
	@mkdir -p $(UNIT_BUILD_DIR)/$*_sim
	@log=$(UNIT_BUILD_DIR)/$*_sim/run.log; \
	built=0; status=0; \
	$(call UNIT_ELAB_CMD,tb_$*,$(UNIT_RTL) $(MACRO_MODELS) $(call unit_tb_files,$*)) \
	  > $(UNIT_BUILD_DIR)/$*_sim/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $(call UNIT_SIM_CMD,tb_$*,$(UNIT_RTL) $(MACRO_MODELS) $(call unit_tb_files,$*),$(SEED),+four_state) \
	    > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_$*,$$log)

# -----------------------------------------------------------------------------
# Verilator
# -----------------------------------------------------------------------------

# Unknown values become random, so the macro models' X on unwritten or
# clobbered words shows up as changing data.
UNIT_VERILATOR := verilator --binary --timing -Wall --assert --x-assign unique --x-initial unique \
  --timescale 1ns/1ps -j $(JOBS) $(VL_COVERAGE) lint/verilator.vlt

$(addprefix test-,$(UNIT_VL_TESTS)): test-unit_%_vl:
	@mkdir -p $(UNIT_BUILD_DIR)/$*_vl
	@log=$(UNIT_BUILD_DIR)/$*_vl/run.log; \
	built=0; status=0; \
	$(UNIT_VERILATOR) --Mdir $(UNIT_BUILD_DIR)/$*_vl/obj --top-module tb_$* \
	  $(UNIT_RTL) -y $(RTL_DIR)/macros $(call unit_tb_files,$*) \
	  > $(UNIT_BUILD_DIR)/$*_vl/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $(UNIT_BUILD_DIR)/$*_vl/obj/Vtb_$* +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    $(call COVERAGE_FILE,unit_$*_vl) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_$*_vl,$$log)
