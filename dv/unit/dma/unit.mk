# -----------------------------------------------------------------------------
# unit.mk
# Unit tests of the DMA engine
# -----------------------------------------------------------------------------

DMA_TB_DIR    := dv/unit/dma
DMA_BUILD_DIR  = $(BUILD_DIR)/unit/dma
DMA_SEEDS     := 1 2

DMA_SIM_TESTS := $(addprefix unit_dma_s,$(DMA_SEEDS))
DMA_VL_TESTS  := unit_dma_vl

TESTS += $(DMA_SIM_TESTS) $(DMA_VL_TESTS)

DMA_RTL = $(RTL_DIR)/pkg/mvd_pkg.sv $(RTL_DIR)/common/mvd_ram_pkg.sv \
  $(RTL_DIR)/common/mvd_ram_1r1w_tile.sv $(RTL_DIR)/common/mvd_ram_1r1w.sv \
  $(RTL_DIR)/common/mvd_fifo.sv $(RTL_DIR)/dma/mvd_dma_pkg.sv \
  $(filter-out %/mvd_dma_pkg.sv,$(sort $(wildcard $(RTL_DIR)/dma/mvd_*.sv)))
DMA_TB = dv/unit/sys/sys_mem_model.sv $(DMA_TB_DIR)/dma_dmem_model.sv \
  $(DMA_TB_DIR)/dma_axi_memory.sv $(DMA_TB_DIR)/tb_dma.sv

# -----------------------------------------------------------------------------
# Simulator
# -----------------------------------------------------------------------------

# Test unit_dma_s<seed>
$(addprefix test-,$(DMA_SIM_TESTS)): test-unit_dma_s%:
	@dir=$(DMA_BUILD_DIR)/s$*_sim; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(call UNIT_SIM_CMD,tb_dma,$(DMA_RTL) $(MACRO_MODELS) $(DMA_TB),$*,) \
	  > $$log 2>&1 || status=$$?; \
	$(call RECORD_RESULT,unit_dma_s$*,$$log)

# -----------------------------------------------------------------------------
# Verilator
# -----------------------------------------------------------------------------

# The testbench's queues and wide literals trip -Wall, so warnings are not
# fatal here. The RTL itself is held by the lint target.
DMA_VERILATOR := verilator --binary --timing --assert --timescale 1ns/1ps -j $(JOBS) \
  --x-assign unique --x-initial unique -Wno-fatal $(VL_COVERAGE) lint/verilator.vlt

test-unit_dma_vl:
	@dir=$(DMA_BUILD_DIR)/vl; mkdir -p $$dir; log=$$dir/run.log; \
	built=0; status=0; \
	$(DMA_VERILATOR) --Mdir $$dir/obj --top-module tb_dma $(DMA_RTL) -y $(RTL_DIR)/macros \
	  $(DMA_TB) > $$dir/build.log 2>&1 || built=$$?; \
	if [ $$built -eq 0 ]; then \
	  $$dir/obj/Vtb_dma +verilator+rand+reset+2 +verilator+seed+$(SEED) \
	    $(call COVERAGE_FILE,unit_dma_vl) > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,unit_dma_vl,$$log)
