# -----------------------------------------------------------------------------
# dv.mk : system testbench builds and program tests
# -----------------------------------------------------------------------------

# Each area keeps its own lists: <area>.txt for the simulator and
# <area>_verilator.txt for the subset also run in Verilator
DV_VLT_LIST   := $(sort $(wildcard dv/tests/lists/*_verilator.txt))
DV_LIST       := $(filter-out $(DV_VLT_LIST),$(sort $(wildcard dv/tests/lists/*.txt)))
DV_TESTS      := $(shell cat $(DV_LIST) /dev/null | sed -e 's/\#.*//')
DV_VLT_TESTS  := $(shell cat $(DV_VLT_LIST) /dev/null | sed -e 's/\#.*//')
DV_MAX_CYCLES ?= 200000

TESTS += $(DV_TESTS) $(addsuffix _vl,$(DV_VLT_TESTS))

# One build per RTL folder, so a mutated copy never reuses the product build
TB_BUILD   = $(BUILD_DIR)/tb/$(subst /,_,$(RTL_DIR))
TB_SOURCES = dv/tb/tb_axi_sub_checker.sv dv/tb/tb_apb_checker.sv dv/tb/tb_axi_memory.sv \
  dv/tb/tb_atb_sink.sv \
  dv/tb/tb_top.sv $(TB_PROOF_CHECKS)
# Proof properties, bound into the core units
TB_PROOF_CHECKS = dv/tb/tb_template_check.sv dv/tb/tb_mmrf_check.sv dv/tb/tb_vmem_check.sv
TB_DEPENDS = $(TB_SOURCES) dv/tb/tb_bus_tests.svh $(wildcard $(RTL_DIR)/*/*.sv) \
  $(wildcard $(RTL_DIR)/*.f)
TB_FILES   = -F $(RTL_DIR)/mvd_top_sim.f +incdir+dv/tb $(TB_SOURCES)

# Cover points, bound into mvd_top in the Verilator build only
TB_COVER   = dv/tb/tb_cover.sv

# The model reads no RTL, so the mutant runs point this at the product build
MODEL_BUILD_DIR ?= $(BUILD_DIR)
MODEL_BIN        = $(MODEL_BUILD_DIR)/model/mvd_model

# The generated code of the core is compiled at -O1, except the two files of
# the sequential functions of the VMEM macros, which stay at -O0 (see the
# file below). The runtime library takes -O0 as in every coverage build.
DV_VERILATOR_MK := dv/verilator_opt.mk

# ------------------------------------------------------------------------------
# Builds
# ------------------------------------------------------------------------------

$(TB_BUILD)/main/elab.stamp: $(TB_DEPENDS) tools/sim.mk
	@mkdir -p $(@D)
	$(call TB_MAIN_ELAB,$(TB_FILES),$(TB_BUILD)/main)
	@touch $@

# The same testbench at 4 lanes, for the tests of dv/tests/lists/lanes4.txt
TB_LANES4_FILES = +define+TB_LANES=4 $(TB_FILES)

$(TB_BUILD)/lanes4/elab.stamp: $(TB_DEPENDS) tools/sim.mk
	@mkdir -p $(@D)
	$(call TB_MAIN_ELAB,$(TB_LANES4_FILES),$(TB_BUILD)/lanes4)
	@touch $@

# Unknown values start random, so that a missing reset shows up as a mismatch.
# Warnings stay non-fatal here because the lint target already holds the RTL.
$(TB_BUILD)/verilator/Vtb_top: $(TB_DEPENDS) $(TB_COVER) dv/dv.mk $(DV_VERILATOR_MK)
	@mkdir -p $(@D)
	verilator --binary --timing --assert -j $(JOBS) --timescale 1ns/1ps \
	  --x-assign unique --x-initial unique -Wno-fatal $(VL_COVERAGE) \
	  -MAKEFLAGS "-f $(abspath $(DV_VERILATOR_MK))" \
	  --Mdir $(TB_BUILD)/verilator --top-module tb_top \
	  -F $(RTL_DIR)/mvd_top_sim.f -Idv/tb $(TB_SOURCES) $(TB_COVER)

.PHONY: tb-build model-build
tb-build: $(TB_BUILD)/main/elab.stamp $(TB_BUILD)/verilator/Vtb_top

# The model is built from dv/model when its Makefile is there. A missing
# binary fails every program test in the runner.
model-build:
	@if [ -f dv/model/Makefile ]; then \
	  $(MAKE) --no-print-directory -C dv/model BUILD_DIR=$(abspath $(MODEL_BUILD_DIR)); \
	else echo "dv/model/Makefile not found, so the reference model is not built"; fi

# ------------------------------------------------------------------------------
# Shared builds of the program tests
# ------------------------------------------------------------------------------

# Each shared build has a lock of its own, so a program test never waits on
# a build that it does not use. A build that fails leaves the run's number
# beside its lock, and the later tests of the same make call report NOBUILD
# at once instead of each trying the build again.
ifndef DV_RUN
DV_RUN := $(shell date +%s%N)
export DV_RUN
endif

DV_BUILD_main      = $(TB_BUILD)/main/elab.stamp
DV_BUILD_verilator = $(TB_BUILD)/verilator/Vtb_top
DV_BUILD_model     = model-build
DV_BUILD_lanes4    = $(TB_BUILD)/lanes4/elab.stamp
DV_LOCK_main       = $(TB_BUILD)/main
DV_LOCK_verilator  = $(TB_BUILD)/verilator
DV_LOCK_model      = $(MODEL_BUILD_DIR)/model
DV_LOCK_lanes4     = $(TB_BUILD)/lanes4
DV_BUILD_KINDS    := main verilator model lanes4

# $(1) build kind, $(2) log
define DV_BUILD
mkdir -p $(dir $(DV_LOCK_$(1))); \
flock $(DV_LOCK_$(1)).lock bash -c ' \
  if [ "$$(cat $(DV_LOCK_$(1)).failed 2> /dev/null)" = "$$DV_RUN" ]; then \
    echo "the $(1) build failed earlier in this run"; exit 1; \
  fi; \
  $(MAKE) --no-print-directory $(DV_BUILD_$(1)) || { echo "$$DV_RUN" > $(DV_LOCK_$(1)).failed; exit 1; }' \
  >> $(2) 2>&1 || built=1
endef

# Started ahead of every test, the Verilator build first because it is the
# longest. Their failures are reported by the tests that need them.
.PHONY: dv-prebuild-main dv-prebuild-verilator dv-prebuild-model
DV_PREBUILDS := dv-prebuild-verilator dv-prebuild-model dv-prebuild-main

$(addprefix dv-prebuild-,$(DV_BUILD_KINDS)): dv-prebuild-%:
	@mkdir -p $(BUILD_DIR)/prebuild; built=0; \
	$(call DV_BUILD,$*,$(BUILD_DIR)/prebuild/$*.log); \
	[ $$built -eq 0 ] || echo "the $* build failed, see $(BUILD_DIR)/prebuild/$*.log"

# ------------------------------------------------------------------------------
# Tests
# ------------------------------------------------------------------------------

# Any program in dv/tests/cases, any rand_<kind>_<seed> and any bus_<test> can
# be run by name, listed or not. The more specific unit test rules win.
test-%:
	@mkdir -p $(BUILD_DIR)/tests/$*
	@log=$(BUILD_DIR)/tests/$*/run.log; built=0; status=0; \
	: > $(BUILD_DIR)/tests/$*/build.log; \
	$(call DV_BUILD,model,$(BUILD_DIR)/tests/$*/build.log); \
	$(call DV_BUILD,main,$(BUILD_DIR)/tests/$*/build.log); \
	if [ $$built -eq 0 ]; then \
	  python3 dv/run_test.py $* --sim main --seed $(SEED) --max-cycles $(DV_MAX_CYCLES) \
	    --model $(MODEL_BIN) --results $(RESULTS_DIR) --work $(abspath $(BUILD_DIR))/tests/$*/work \
	    --run-cmd '$(call TB_MAIN_RUN,$(TB_FILES),$(TB_BUILD)/main)' > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,$*,$$log)

test-%_vl:
	@mkdir -p $(BUILD_DIR)/tests/$*_vl
	@log=$(BUILD_DIR)/tests/$*_vl/run.log; built=0; status=0; \
	: > $(BUILD_DIR)/tests/$*_vl/build.log; \
	$(call DV_BUILD,model,$(BUILD_DIR)/tests/$*_vl/build.log); \
	$(call DV_BUILD,verilator,$(BUILD_DIR)/tests/$*_vl/build.log); \
	if [ $$built -eq 0 ]; then \
	  python3 dv/run_test.py $* --sim verilator --seed $(SEED) --max-cycles $(DV_MAX_CYCLES) \
	    --model $(MODEL_BIN) --results $(RESULTS_DIR) --result-name $*_vl --work $(abspath $(BUILD_DIR))/tests/$*_vl/work \
	    --run-cmd '$(TB_BUILD)/verilator/Vtb_top +verilator+rand+reset+2 +verilator+seed+$(SEED) $(call COVERAGE_FILE,$*_vl)' \
	    > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,$*_vl,$$log)

# A name ending in _l4 runs its program at 4 lanes, on the model and on the
# 4-lane build
test-%_l4:
	@mkdir -p $(BUILD_DIR)/tests/$*_l4
	@log=$(BUILD_DIR)/tests/$*_l4/run.log; built=0; status=0; \
	: > $(BUILD_DIR)/tests/$*_l4/build.log; \
	$(call DV_BUILD,model,$(BUILD_DIR)/tests/$*_l4/build.log); \
	$(call DV_BUILD,lanes4,$(BUILD_DIR)/tests/$*_l4/build.log); \
	if [ $$built -eq 0 ]; then \
	  python3 dv/run_test.py $* --sim main --lanes 4 --seed $(SEED) --max-cycles $(DV_MAX_CYCLES) \
	    --model $(MODEL_BIN) --results $(RESULTS_DIR) --result-name $*_l4 --work $(abspath $(BUILD_DIR))/tests/$*_l4/work \
	    --run-cmd '$(call TB_MAIN_RUN,$(TB_LANES4_FILES),$(TB_BUILD)/lanes4)' > $$log 2>&1 || status=$$?; \
	fi; \
	$(call RECORD_RESULT,$*_l4,$$log)

# ------------------------------------------------------------------------------
# Model checks
# ------------------------------------------------------------------------------

# The model's own checks against NumPy and the loop program rules, run as one
# test of make test after the shared model build
TESTS += model_check

test-model_check:
	@mkdir -p $(BUILD_DIR)/tests/model_check
	@log=$(BUILD_DIR)/tests/model_check/run.log; built=0; status=0; \
	: > $(BUILD_DIR)/tests/model_check/build.log; \
	$(call DV_BUILD,model,$(BUILD_DIR)/tests/model_check/build.log); \
	if [ $$built -eq 0 ]; then \
	  $(MAKE) --no-print-directory -C dv/model check BUILD_DIR=$(abspath $(MODEL_BUILD_DIR)) \
	    > $$log 2>&1 || status=$$?; \
	  [ $$status -eq 0 ] && echo "TEST PASSED" >> $$log; \
	fi; \
	$(call RECORD_RESULT,model_check,$$log)

# ------------------------------------------------------------------------------
# Interrupt and trigger latency
# ------------------------------------------------------------------------------

# Each seed holds 200 trials, and the checker reads the simulator's commit log
# and stimulus of every run. A test runs first unless the test step has just
# run it, and a failed comparison of a run does not stop its latency from
# being measured.
IRQ_LATENCY_SEEDS  := 1 2 3 4 5
TRIG_LATENCY_SEEDS := 1 2 3 4 5
LATENCY_WORK        = $(abspath $(BUILD_DIR))/tests

# Every start_l of these programs must issue its kernel's first packet exactly
# 2 cycles later. They have no interrupt and no rti, which may end a kernel
# before its first packet, and no first packet pops an empty queue, which
# would hold it.
STARTL_TESTS := couple_startl_resident couple_startl_absent couple_startl_partial \
  couple_prefetch_overlap couple_wait_loose couple_slp_loops couple_bcq_kernel \
  couple_pipeline

IRQ_LATENCY_TESTS    = $(addprefix rand_irqlat_,$(IRQ_LATENCY_SEEDS))
TRIG_LATENCY_TESTS   = $(addprefix rand_triglat_,$(TRIG_LATENCY_SEEDS))
LATENCY_TESTS        = $(IRQ_LATENCY_TESTS) $(TRIG_LATENCY_TESTS) $(STARTL_TESTS)

# The runs of all three trials share one parallel make, the long interrupt
# seeds first, and every check then runs even when an earlier one fails.
# With LATENCY_RUN=no a trial target only checks the logs already written.
LATENCY_RUN ?= yes

# Sources whose change makes a run's logs stale
LATENCY_SOURCES = $(RTL_DIR) dv tools Makefile

# A run is taken as it stands when it has a result and a commit log and no
# source is newer than its result. Any other run is made again.
latency-run-%:
	@result=$(RESULTS_DIR)/$*.result; \
	if [ -f $$result ] && [ -f $(LATENCY_WORK)/$*/work/sim_main.commit ] && \
	  [ -z "$$(find $(LATENCY_SOURCES) -name __pycache__ -prune -o -type f -newer $$result \
	    -print -quit)" ]; then \
	  echo "$* read from the run of $$(date -r $$result '+%F %T')"; \
	else \
	  $(MAKE) --no-print-directory test-$*; \
	fi

.PHONY: latency irq-latency trig-latency startl-latency
latency:
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix latency-run-,$(LATENCY_TESTS))
	@failed=0; \
	for trial in startl irq trig; do \
	  $(MAKE) --no-print-directory $$trial-latency LATENCY_RUN=no || failed=1; \
	done; \
	exit $$failed

startl-latency:
ifeq ($(LATENCY_RUN),yes)
	-@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix latency-run-,$(STARTL_TESTS))
endif
	python3 dv/check_latency.py startl --min-trials 10 \
	  $(foreach test,$(STARTL_TESTS),--run $(LATENCY_WORK)/$(test)/work/$(test).load:$(LATENCY_WORK)/$(test)/work/sim_main.commit)

irq-latency:
ifeq ($(LATENCY_RUN),yes)
	-@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix latency-run-,$(IRQ_LATENCY_TESTS))
endif
	python3 dv/check_latency.py irq --ivec 0x700 --min-trials 1000 \
	  $(foreach seed,$(IRQ_LATENCY_SEEDS),--run $(LATENCY_WORK)/rand_irqlat_$(seed)/work/rand_irqlat_$(seed).stim:$(LATENCY_WORK)/rand_irqlat_$(seed)/work/sim_main.commit)

trig-latency:
ifeq ($(LATENCY_RUN),yes)
	-@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix latency-run-,$(TRIG_LATENCY_TESTS))
endif
	python3 dv/check_latency.py trig --min-trials 1000 \
	  $(foreach seed,$(TRIG_LATENCY_SEEDS),--run $(LATENCY_WORK)/rand_triglat_$(seed)/work/rand_triglat_$(seed).stim:$(LATENCY_WORK)/rand_triglat_$(seed)/work/sim_main.commit:$(LATENCY_WORK)/rand_triglat_$(seed)/work/rand_triglat_$(seed).s)

# ------------------------------------------------------------------------------
# FFT seeds
# ------------------------------------------------------------------------------

# Each seed is a program fft4096_s<seed> written by the generator with its own
# QPSK input, compared with the model like any program test. The summary then
# reads every simulator image, and a seed that did not pass fails the target.
FFT_SEEDS := $(shell seq 1 30)
FFT_WORK   = $(abspath $(BUILD_DIR))/tests

.PHONY: fft-seeds
fft-seeds:
	-@$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix test-fft4096_s,$(FFT_SEEDS))
	@failed=0; \
	for seed in $(FFT_SEEDS); do \
	  if [ "$$(cat $(RESULTS_DIR)/fft4096_s$$seed.result 2> /dev/null)" != PASS ]; then \
	    echo "FAIL: fft4096_s$$seed did not pass"; failed=1; \
	  fi; \
	done; \
	python3 dv/tests/cases/fft4096.py \
	  $(foreach seed,$(FFT_SEEDS),--run $(seed):$(FFT_WORK)/fft4096_s$(seed)/work/fft4096_s$(seed).load:$(FFT_WORK)/fft4096_s$(seed)/work/sim_main.img) \
	  || failed=1; \
	exit $$failed

# ------------------------------------------------------------------------------
# Chained demap
# ------------------------------------------------------------------------------

# The FFT kernel alone, the demap alone and the pair, each in its own run,
# measured on the simulator's commit logs, with the FFT data in half 0 and then
# in half 1
RX_CHAINS      := rx_chain rx_chain_h1
RX_CHAIN_TESTS := $(foreach chain,$(RX_CHAINS),$(chain)_fft $(chain)_demap $(chain))

.PHONY: rx-chain
rx-chain:
	-@$(MAKE) --no-print-directory -j$(JOBS) $(addprefix test-,$(RX_CHAIN_TESTS))
	@failed=0; \
	for chain in $(RX_CHAINS); do \
	  echo "$$chain:"; \
	  python3 dv/check_chain.py \
	    --fft dv/tests/cases/$${chain}_fft.s:$(LATENCY_WORK)/$${chain}_fft/work/sim_main.commit \
	    --demap dv/tests/cases/$${chain}_demap.s:$(LATENCY_WORK)/$${chain}_demap/work/sim_main.commit \
	    --chain dv/tests/cases/$$chain.s:$(LATENCY_WORK)/$$chain/work/sim_main.commit \
	    || failed=1; \
	done; \
	exit $$failed

# ------------------------------------------------------------------------------
# Steady-state receive chain
# ------------------------------------------------------------------------------

# Four symbols through the chain in alternating halves. The program's own
# check measures the cycles per symbol, and the target prints its figures.
.PHONY: rx-steady
rx-steady:
	-@$(MAKE) --no-print-directory test-rx_steady
	@if [ -f $(LATENCY_WORK)/rx_steady/work/numeric.log ]; then \
	  grep -v '^\$$' $(LATENCY_WORK)/rx_steady/work/numeric.log; \
	else echo "FAIL: rx_steady has no NumPy check log"; fi
	@[ "$$(cat $(RESULTS_DIR)/rx_steady.result 2> /dev/null)" = PASS ]

# ------------------------------------------------------------------------------
# Trace port rate
# ------------------------------------------------------------------------------

# trace_sync_min asks for a SYNC after every byte, so the encoder offers more
# than the port carries for the whole program. The port must then carry full
# 4-byte transfers in consecutive cycles, at least for as long as a full
# 256-byte FIFO takes to drain.
TRACE_RATE_TEST    := trace_sync_min
TRACE_RATE_MIN_RUN := 64

.PHONY: trace-rate
trace-rate:
	-@$(MAKE) --no-print-directory test-$(TRACE_RATE_TEST)
	@[ "$$(cat $(RESULTS_DIR)/$(TRACE_RATE_TEST).result 2> /dev/null)" = PASS ] || \
	  echo "FAIL: $(TRACE_RATE_TEST) did not pass"
	python3 dv/trace_rate.py $(LATENCY_WORK)/$(TRACE_RATE_TEST)/work/sim_main.atb \
	  --min-run $(TRACE_RATE_MIN_RUN)
	@[ "$$(cat $(RESULTS_DIR)/$(TRACE_RATE_TEST).result 2> /dev/null)" = PASS ]
