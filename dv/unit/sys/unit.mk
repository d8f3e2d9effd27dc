# -----------------------------------------------------------------------------
# unit.mk
# Unit tests of the AXI subordinate, control and top
# -----------------------------------------------------------------------------

SYS_TB_DIR    := dv/unit/sys
SYS_BUILD_DIR  = $(BUILD_DIR)/unit/sys
SYS_AXI_SEEDS := 1 2 3

SYS_SIM_TESTS := $(addprefix unit_sys_axi_s,$(SYS_AXI_SEEDS)) unit_sys_ctrl unit_sys_top
SYS_VL_TESTS  := unit_sys_axi_vl unit_sys_ctrl_vl unit_sys_top_vl

TESTS += $(SYS_SIM_TESTS) $(SYS_VL_TESTS)

SYS_AXI_FILES = $(RTL_DIR)/pkg/mvd_pkg.sv $(RTL_DIR)/common/mvd_fifo.sv \
  $(RTL_DIR)/sys/mvd_axi_sub_pkg.sv \
  $(RTL_DIR)/sys/mvd_axi_sub_rd.sv $(RTL_DIR)/sys/mvd_axi_sub_wr.sv \
  $(RTL_DIR)/sys/mvd_axi_sub_imem.sv $(RTL_DIR)/sys/mvd_axi_sub.sv \
  $(SYS_TB_DIR)/sys_mem_model.sv $(SYS_TB_DIR)/tb_axi_sub.sv
SYS_CTRL_FILES = $(RTL_DIR)/pkg/mvd_pkg.sv $(RTL_DIR)/sys/mvd_ctrl.sv $(SYS_TB_DIR)/tb_ctrl.sv
SYS_TOP_FILES = -F $(RTL_DIR)/mvd_top_sim.f $(SYS_TB_DIR)/tb_top_smoke.sv

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

$(addprefix test-unit_sys_axi_s,$(SYS_AXI_SEEDS)): test-unit_sys_axi_s%:
	@dir=$(SYS_BUILD_DIR)/axi_s$*; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(call UNIT_SIM_CMD,tb_axi_sub,$(SYS_AXI_FILES),$*,) > $$log 2>&1 || status=$$?; \
	$(call RECORD_RESULT,unit_sys_axi_s$*,$$log)

test-unit_sys_ctrl:
	@dir=$(SYS_BUILD_DIR)/ctrl; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(call UNIT_SIM_CMD,tb_ctrl,$(SYS_CTRL_FILES),$(SEED),) > $$log 2>&1 || status=$$?; \
	$(call RECORD_RESULT,unit_sys_ctrl,$$log)

test-unit_sys_top:
	@dir=$(SYS_BUILD_DIR)/top; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(call UNIT_SIM_CMD,tb_top_smoke,$(SYS_TOP_FILES),$(SEED),) > $$log 2>&1 || status=$$?; \
	$(call RECORD_RESULT,unit_sys_top,$$log)

# -----------------------------------------------------------------------------
# Verilator
# -----------------------------------------------------------------------------

# Test benches use queues and wide literals that -Wall flags, so the
# warnings are reported and not fatal here.
SYS_VERILATOR := verilator --binary --timing --assert --timescale 1ns/1ps -j $(JOBS) \
  -Wno-fatal $(VL_COVERAGE) lint/verilator.vlt

# sys_vl_test: name, top, files
define sys_vl_test
@dir=$(SYS_BUILD_DIR)/$(1); mkdir -p $$dir; log=$$dir/run.log; \
built=0; status=0; \
$(SYS_VERILATOR) --Mdir $$dir/obj --top-module $(2) $(3) > $$dir/build.log 2>&1 || built=$$?; \
if [ $$built -eq 0 ]; then \
  $$dir/obj/V$(2) +verilator+seed+$(SEED) $(call COVERAGE_FILE,unit_sys_$(1)) > $$log 2>&1 || status=$$?; \
fi; \
$(call RECORD_RESULT,unit_sys_$(1),$$log)
endef

test-unit_sys_axi_vl:
	$(call sys_vl_test,axi_vl,tb_axi_sub,$(SYS_AXI_FILES))

test-unit_sys_ctrl_vl:
	$(call sys_vl_test,ctrl_vl,tb_ctrl,$(SYS_CTRL_FILES))

test-unit_sys_top_vl:
	$(call sys_vl_test,top_vl,tb_top_smoke,$(SYS_TOP_FILES))
