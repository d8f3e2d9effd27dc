# -----------------------------------------------------------------------------
# unit.mk
# Unit tests of the vector memory
# -----------------------------------------------------------------------------

VMEM_BUILD_DIR  = $(BUILD_DIR)/unit/vmem
VMEM_TB_DIR    := dv/unit/vmem

VMEM_RTL = $(RTL_DIR)/pkg/mvd_pkg.sv $(RTL_DIR)/common/mvd_ram_pkg.sv $(RTL_DIR)/common/mvd_ram_sp_mask.sv \
  $(RTL_DIR)/common/mvd_ram_1r1w_tile.sv $(RTL_DIR)/common/mvd_mem_share.sv \
  $(sort $(wildcard $(RTL_DIR)/vmem/*.sv))

# Bench name, top module and testbench files
VMEM_BENCHES := unit formal
vmem_top_unit     := tb_vmem
vmem_files_unit   = $(VMEM_TB_DIR)/vmem_check.sv $(VMEM_TB_DIR)/tb_vmem.sv
vmem_top_formal   := tb_vmem_formal
vmem_files_formal = $(FORMAL_DIR)/mvd_vmem_formal.sv $(VMEM_TB_DIR)/tb_vmem_formal.sv

TESTS += $(foreach bench,$(VMEM_BENCHES),vmem_$(bench)_sim vmem_$(bench)_vlt)

# ------------------------------------------------------------------------------
# Simulator
# ------------------------------------------------------------------------------

test-vmem_%_sim:
	@mkdir -p $(VMEM_BUILD_DIR)/$*_sim
	@log=$(VMEM_BUILD_DIR)/$*_sim/run.log; \
	built=0; status=0; \
	$(call UNIT_ELAB_CMD,$(vmem_top_$*),$(VMEM_RTL) $(MACRO_MODELS) $(vmem_files_$*)) \
	  > $(VMEM_BUILD_DIR)/$*_sim/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $(call UNIT_SIM_CMD,$(vmem_top_$*),$(VMEM_RTL) $(MACRO_MODELS) $(vmem_files_$*),$(SEED)) \
	    > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,vmem_$*_sim,$$log)

# ------------------------------------------------------------------------------
# Verilator
# ------------------------------------------------------------------------------

test-vmem_%_vlt:
	@mkdir -p $(VMEM_BUILD_DIR)/$*_vlt
	@log=$(VMEM_BUILD_DIR)/$*_vlt/run.log; \
	built=0; status=0; \
	$(UNIT_VERILATOR) --Mdir $(VMEM_BUILD_DIR)/$*_vlt/obj --top-module $(vmem_top_$*) \
	  $(VMEM_RTL) -y $(RTL_DIR)/macros $(vmem_files_$*) \
	  > $(VMEM_BUILD_DIR)/$*_vlt/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $(VMEM_BUILD_DIR)/$*_vlt/obj/V$(vmem_top_$*) +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    $(call COVERAGE_FILE,vmem_$*_vlt) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,vmem_$*_vlt,$$log)
