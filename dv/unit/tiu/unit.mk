# -----------------------------------------------------------------------------
# unit.mk
# Unit tests of the interrupt and trigger unit
# -----------------------------------------------------------------------------

TIU_TB_DIR    := dv/unit/tiu
TIU_BUILD_DIR  = $(BUILD_DIR)/unit/tiu
TIU_SEEDS     := 1 2 3
TIU_CYCLES    ?= 3000

TIU_SIM_TESTS := $(addprefix unit_tiu_s,$(TIU_SEEDS))
TIU_VL_TESTS  := unit_tiu_vl
CNT_TESTS     := unit_counters_s1 unit_counters_vl

TESTS += $(TIU_SIM_TESTS) $(TIU_VL_TESTS) $(CNT_TESTS)

TIU_FILES = $(RTL_DIR)/pkg/mvd_pkg.sv $(RTL_DIR)/tiu/mvd_tiu_pkg.sv \
  $(RTL_DIR)/tiu/mvd_tiu_irq.sv $(RTL_DIR)/tiu/mvd_tiu_trig.sv $(RTL_DIR)/tiu/mvd_tiu.sv \
  $(TIU_TB_DIR)/tb_tiu.sv

COUNTER_FILES = $(RTL_DIR)/pkg/mvd_pkg.sv $(RTL_DIR)/sys/mvd_counters.sv \
  $(TIU_TB_DIR)/tb_counters.sv

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

# Test unit_tiu_s<seed>, each phase running TIU_CYCLES cycles
$(addprefix test-,$(TIU_SIM_TESTS)): test-unit_tiu_s%:
	@dir=$(TIU_BUILD_DIR)/s$*; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(call UNIT_ELAB_CMD,tb_tiu,$(TIU_FILES)) > $$dir/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $(call UNIT_SIM_CMD,tb_tiu,$(TIU_FILES),$*,+cycles=$(TIU_CYCLES)) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_tiu_s$*,$$log)

# -----------------------------------------------------------------------------
# Verilator
# -----------------------------------------------------------------------------

test-unit_tiu_vl:
	@dir=$(TIU_BUILD_DIR)/vl; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(UNIT_VERILATOR) $(TIU_TB_DIR)/tiu_waivers.vlt --Mdir $$dir/obj --top-module tb_tiu \
	  $(TIU_FILES) > $$dir/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $$dir/obj/Vtb_tiu +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    +cycles=$(TIU_CYCLES) $(call COVERAGE_FILE,unit_tiu_vl) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_tiu_vl,$$log)

# -----------------------------------------------------------------------------
# Debug counters
# -----------------------------------------------------------------------------

test-unit_counters_s1:
	@dir=$(TIU_BUILD_DIR)/counters_s1; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(call UNIT_ELAB_CMD,tb_counters,$(COUNTER_FILES)) > $$dir/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $(call UNIT_SIM_CMD,tb_counters,$(COUNTER_FILES),1,) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_counters_s1,$$log)

test-unit_counters_vl:
	@dir=$(TIU_BUILD_DIR)/counters_vl; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(UNIT_VERILATOR) $(TIU_TB_DIR)/tiu_waivers.vlt --Mdir $$dir/obj --top-module tb_counters \
	  $(COUNTER_FILES) > $$dir/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $$dir/obj/Vtb_counters +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    $(call COVERAGE_FILE,unit_counters_vl) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_counters_vl,$$log)
