# -----------------------------------------------------------------------------
# unit.mk
# Unit tests and lint of vector issue and the lane array
# -----------------------------------------------------------------------------

LANE_TB_DIR    := dv/unit/lane
LANE_BUILD_DIR  = $(BUILD_DIR)/lane
LANE_COUNTS    := 4 16
LANE_SEEDS     := 1 2 3
LANE_CYCLES    ?= 20000

LANE_SIM_TESTS := $(foreach lanes,$(LANE_COUNTS),$(foreach seed,$(LANE_SEEDS),unit_lane$(lanes)_s$(seed)))
LANE_VL_TESTS  := unit_lane4_vl

TESTS += $(LANE_SIM_TESTS) $(LANE_VL_TESTS)

LANE_WAIVERS := lint/verilator.vlt $(LANE_TB_DIR)/lane_waivers.vlt

LANE_RTL = $(RTL_DIR)/pkg/mvd_pkg.sv $(RTL_DIR)/lane/mvd_lane_pkg.sv \
  $(filter-out %_pkg.sv,$(sort $(wildcard $(RTL_DIR)/lane/mvd_*.sv)))

lane_tb = $(LANE_TB_DIR)/lane_ref_pkg.sv $(LANE_TB_DIR)/tb_lane_array.sv $(LANE_TB_DIR)/tb_lane$(1).sv

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

# Test unit_lane<lanes>_s<seed>
$(addprefix test-,$(LANE_SIM_TESTS)): test-unit_lane%:
	@dir=$(LANE_BUILD_DIR)/$*_sim; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(call UNIT_SIM_CMD,tb_lane$(word 1,$(subst _s, ,$*)),$(LANE_RTL) \
	  $(call lane_tb,$(word 1,$(subst _s, ,$*))),$(word 2,$(subst _s, ,$*)),+cycles=$(LANE_CYCLES)) \
	  > $$log 2>&1 || status=$$?; \
	$(call RECORD_RESULT,unit_lane$*,$$log)

# -----------------------------------------------------------------------------
# Verilator
# -----------------------------------------------------------------------------

# Verilator builds the 4-lane bench only, because the 16-lane build takes
# several minutes. Both sizes run in the simulator above.
test-unit_lane4_vl:
	@dir=$(LANE_BUILD_DIR)/4_vl; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(UNIT_VERILATOR) $(LANE_WAIVERS) --Mdir $$dir/obj --top-module tb_lane4 \
	  $(LANE_RTL) $(call lane_tb,4) > $$dir/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $$dir/obj/Vtb_lane4 +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    +cycles=$(LANE_CYCLES) $(call COVERAGE_FILE,unit_lane4_vl) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_lane4_vl,$$log)

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

.PHONY: lint-lane
lint-lane:
	@mkdir -p $(LANE_BUILD_DIR)
	for lanes in $(LANE_COUNTS); do \
	  $(VERILATOR_LINT) $(LANE_WAIVERS) $(LANE_RTL) --top-module mvd_lane_array \
	    -GLANES=$$lanes || exit 1; \
	  $(SLANG_LINT) $(LANE_RTL) --top mvd_lane_array -G LANES=$$lanes || exit 1; \
	done
	$(VERILATOR_LINT) $(RTL_DIR)/pkg/mvd_pkg.sv $(RTL_DIR)/lane/mvd_vissue.sv --top-module mvd_vissue
	$(SLANG_LINT) $(RTL_DIR)/pkg/mvd_pkg.sv $(RTL_DIR)/lane/mvd_vissue.sv --top mvd_vissue

# -----------------------------------------------------------------------------
# Line and branch coverage
# -----------------------------------------------------------------------------

# Runs the 4-lane bench with Verilator's line coverage, which counts every
# branch of an if or case as a line, and writes an annotated copy of the RTL
.PHONY: coverage-lane
coverage-lane:
	@dir=$(LANE_BUILD_DIR)/coverage; rm -rf $$dir; mkdir -p $$dir; \
	$(UNIT_VERILATOR) --coverage-line $(LANE_WAIVERS) --Mdir $$dir/obj --top-module tb_lane4 \
	  $(LANE_RTL) $(call lane_tb,4) > $$dir/build.log 2>&1 || exit 1; \
	(cd $$dir && obj/Vtb_lane4 +verilator+seed+$(SEED) +cycles=$(LANE_CYCLES) > run.log 2>&1) || exit 1; \
	grep -q '^TEST PASSED' $$dir/run.log || exit 1; \
	verilator_coverage --annotate $$dir/annotated --annotate-min 1 \
	  $$dir/coverage.dat > $$dir/summary.log 2>&1 || exit 1; \
	cat $$dir/summary.log
