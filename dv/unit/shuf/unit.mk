# -----------------------------------------------------------------------------
# unit.mk
# Unit tests of the shuffle unit and its template memory
# -----------------------------------------------------------------------------

SHUF_TB_DIR    := dv/unit/shuf
SHUF_BUILD_DIR  = $(BUILD_DIR)/unit/shuf
SHUF_CYCLES    ?= 20000

# Bench name, top module and testbench files
SHUF_BENCHES    := shuf16 shuf4 shuf_formal
shuf_top_shuf16 := tb_shuf16
shuf_top_shuf4  := tb_shuf4
shuf_top_shuf_formal := tb_shuf_formal
shuf_files_shuf16 = $(SHUF_TB_DIR)/shuf_bench.sv $(SHUF_TB_DIR)/tb_shuf16.sv
shuf_files_shuf4  = $(SHUF_TB_DIR)/shuf_bench.sv $(SHUF_TB_DIR)/tb_shuf4.sv
shuf_files_shuf_formal = $(FORMAL_DIR)/mvd_shuf_formal.sv $(SHUF_TB_DIR)/tb_shuf_formal.sv

SHUF_RTL = $(RTL_DIR)/pkg/mvd_pkg.sv $(RTL_DIR)/common/mvd_ram_pkg.sv \
  $(RTL_DIR)/common/mvd_ram_1r1w_tile.sv $(RTL_DIR)/common/mvd_ram_1r1w.sv \
  $(sort $(wildcard $(RTL_DIR)/shuf/mvd_*.sv))

# The 16-lane bench runs in the simulator only, because its Verilator build
# takes about three minutes
SHUF_VL_BENCHES := shuf4 shuf_formal

TESTS += $(foreach bench,$(SHUF_BENCHES),unit_$(bench)_sim) \
  $(foreach bench,$(SHUF_VL_BENCHES),unit_$(bench)_vl)

# ------------------------------------------------------------------------------
# Simulator
# ------------------------------------------------------------------------------

$(foreach bench,$(SHUF_BENCHES),test-unit_$(bench)_sim): test-unit_%_sim:
	@mkdir -p $(SHUF_BUILD_DIR)/$*_sim
	@log=$(SHUF_BUILD_DIR)/$*_sim/run.log; \
	built=0; status=0; \
	$(call UNIT_ELAB_CMD,$(shuf_top_$*),$(SHUF_RTL) $(MACRO_MODELS) $(shuf_files_$*)) \
	  > $(SHUF_BUILD_DIR)/$*_sim/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $(call UNIT_SIM_CMD,$(shuf_top_$*),$(SHUF_RTL) $(MACRO_MODELS) $(shuf_files_$*),$(SEED),+cycles=$(SHUF_CYCLES)) \
	    > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_$*_sim,$$log)

# ------------------------------------------------------------------------------
# Verilator
# ------------------------------------------------------------------------------

$(foreach bench,$(SHUF_VL_BENCHES),test-unit_$(bench)_vl): test-unit_%_vl:
	@mkdir -p $(SHUF_BUILD_DIR)/$*_vl
	@log=$(SHUF_BUILD_DIR)/$*_vl/run.log; \
	built=0; status=0; \
	$(UNIT_VERILATOR) --Mdir $(SHUF_BUILD_DIR)/$*_vl/obj --top-module $(shuf_top_$*) \
	  $(SHUF_RTL) -y $(RTL_DIR)/macros $(shuf_files_$*) \
	  > $(SHUF_BUILD_DIR)/$*_vl/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $(SHUF_BUILD_DIR)/$*_vl/obj/V$(shuf_top_$*) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    +cycles=$(SHUF_CYCLES) $(call COVERAGE_FILE,unit_$*_vl) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_$*_vl,$$log)

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

.PHONY: lint-shuf
lint-shuf:
	for lanes in 4 16; do \
	  $(VERILATOR_LINT) $(SHUF_RTL) -y $(RTL_DIR)/macros --top-module mvd_shuf -GLANES=$$lanes \
	    || exit 1; \
	  $(SLANG_LINT) $(SHUF_RTL) -y $(RTL_DIR)/macros --top mvd_shuf -G LANES=$$lanes || exit 1; \
	done

# -----------------------------------------------------------------------------
# Line and branch coverage
# -----------------------------------------------------------------------------

# Runs the 4-lane bench with Verilator's line coverage and writes an annotated
# copy of the RTL
.PHONY: coverage-shuf
coverage-shuf:
	@dir=$(SHUF_BUILD_DIR)/coverage; rm -rf $$dir; mkdir -p $$dir; \
	$(UNIT_VERILATOR) --coverage-line --Mdir $$dir/obj --top-module tb_shuf4 \
	  $(SHUF_RTL) -y $(RTL_DIR)/macros $(shuf_files_shuf4) > $$dir/build.log 2>&1 || exit 1; \
	(cd $$dir && obj/Vtb_shuf4 +verilator+seed+$(SEED) +cycles=$(SHUF_CYCLES) > run.log 2>&1) \
	  || exit 1; \
	grep -q '^TEST PASSED' $$dir/run.log || exit 1; \
	verilator_coverage --annotate $$dir/annotated --annotate-min 1 \
	  $$dir/coverage.dat > $$dir/summary.log 2>&1 || exit 1; \
	cat $$dir/summary.log
