# -----------------------------------------------------------------------------
# unit.mk
# Unit tests of the matrix register file
# -----------------------------------------------------------------------------

MMRF_TB_DIR    := dv/unit/mmrf
MMRF_BUILD_DIR  = $(BUILD_DIR)/unit/mmrf
MMRF_COUNTS    := 4 16
MMRF_CYCLES    ?= 20000

MMRF_SIM_TESTS := $(foreach lanes,$(MMRF_COUNTS),unit_mmrf$(lanes)_sim)
MMRF_VL_TESTS  := $(foreach lanes,$(MMRF_COUNTS),unit_mmrf$(lanes)_vl)

TESTS += $(MMRF_SIM_TESTS) $(MMRF_VL_TESTS) unit_mmrf_formal_sim unit_mmrf_formal_vl

MMRF_WAIVERS := lint/verilator.vlt $(MMRF_TB_DIR)/mmrf_waivers.vlt

MMRF_RTL = $(RTL_DIR)/pkg/mvd_pkg.sv $(RTL_DIR)/mmrf/mvd_mmrf_pkg.sv \
  $(RTL_DIR)/mmrf/mvd_mmrf_array.sv $(RTL_DIR)/mmrf/mvd_mmrf.sv

mmrf_tb = $(MMRF_TB_DIR)/tb_mmrf_unit.sv $(MMRF_TB_DIR)/tb_mmrf$(1).sv

# The proof harness under random stimulus, with its properties as
# concurrent assertions
MMRF_FORMAL_TB = $(FORMAL_DIR)/mvd_mmrf_formal.sv $(MMRF_TB_DIR)/tb_mmrf_formal.sv

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

# Test unit_mmrf<lanes>_sim
$(addprefix test-,$(MMRF_SIM_TESTS)): test-unit_mmrf%_sim:
	@dir=$(MMRF_BUILD_DIR)/$*_sim; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(call UNIT_ELAB_CMD,tb_mmrf$*,$(MMRF_RTL) $(call mmrf_tb,$*)) \
	  > $$dir/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $(call UNIT_SIM_CMD,tb_mmrf$*,$(MMRF_RTL) $(call mmrf_tb,$*),$(SEED),+cycles=$(MMRF_CYCLES)) \
	    > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_mmrf$*_sim,$$log)

# -----------------------------------------------------------------------------
# Verilator
# -----------------------------------------------------------------------------

# Test unit_mmrf<lanes>_vl, from random initial values
$(addprefix test-,$(MMRF_VL_TESTS)): test-unit_mmrf%_vl:
	@dir=$(MMRF_BUILD_DIR)/$*_vl; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(UNIT_VERILATOR) $(MMRF_WAIVERS) --Mdir $$dir/obj --top-module tb_mmrf$* \
	  $(MMRF_RTL) $(call mmrf_tb,$*) > $$dir/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $$dir/obj/Vtb_mmrf$* +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    +cycles=$(MMRF_CYCLES) $(call COVERAGE_FILE,unit_mmrf$*_vl) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_mmrf$*_vl,$$log)

test-unit_mmrf_formal_sim:
	@dir=$(MMRF_BUILD_DIR)/formal_sim; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(call UNIT_ELAB_CMD,tb_mmrf_formal,$(MMRF_RTL) $(MMRF_FORMAL_TB)) \
	  > $$dir/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $(call UNIT_SIM_CMD,tb_mmrf_formal,$(MMRF_RTL) $(MMRF_FORMAL_TB),$(SEED)) \
	    > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_mmrf_formal_sim,$$log)

test-unit_mmrf_formal_vl:
	@dir=$(MMRF_BUILD_DIR)/formal_vl; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(UNIT_VERILATOR) $(MMRF_WAIVERS) --Mdir $$dir/obj --top-module tb_mmrf_formal \
	  $(MMRF_RTL) $(MMRF_FORMAL_TB) > $$dir/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $$dir/obj/Vtb_mmrf_formal +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    $(call COVERAGE_FILE,unit_mmrf_formal_vl) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_mmrf_formal_vl,$$log)

# -----------------------------------------------------------------------------
# Line and branch coverage
# -----------------------------------------------------------------------------

.PHONY: coverage-mmrf
coverage-mmrf:
	@dir=$(MMRF_BUILD_DIR)/coverage; rm -rf $$dir; mkdir -p $$dir; \
	$(UNIT_VERILATOR) --coverage-line $(MMRF_WAIVERS) --Mdir $$dir/obj --top-module tb_mmrf4 \
	  $(MMRF_RTL) $(call mmrf_tb,4) > $$dir/build.log 2>&1 || exit 1; \
	(cd $$dir && obj/Vtb_mmrf4 +verilator+seed+$(SEED) +cycles=$(MMRF_CYCLES) > run.log 2>&1) || exit 1; \
	grep -q '^TEST PASSED' $$dir/run.log || exit 1; \
	verilator_coverage --annotate $$dir/annotated --annotate-min 1 \
	  $$dir/coverage.dat > $$dir/summary.log 2>&1 || exit 1; \
	cat $$dir/summary.log
