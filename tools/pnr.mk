# -----------------------------------------------------------------------------
# pnr.mk
# Layout and equivalence command lines of one unit
# -----------------------------------------------------------------------------

TOOL_COMMANDS += laypnr eqcheck

# -----------------------------------------------------------------------------
# Settings
# -----------------------------------------------------------------------------

# The virtual clock of the port delays follows the arrival of the unit's clock
# tree at its registers (tools/pnr_align.tcl). The flow variable
# PNR_ALIGN_VIRTUAL_CLOCKS=1 left the latency of the SDC in place, so the
# command runs as a hook of the steps that time the design.
PNR_ALIGN_HOOK   := $(abspath tools/pnr_align.tcl)
PNR_FLOW_OPTIONS ?= PRE_FLOORPLAN_TCL=$(PNR_ALIGN_HOOK) PRE_CTS_TCL=$(PNR_ALIGN_HOOK) \
  PRE_GLOBAL_ROUTE_TCL=$(PNR_ALIGN_HOOK) PRE_FINAL_REPORT_TCL=$(PNR_ALIGN_HOOK)

PNR_DIR    ?= $(BUILD_DIR)/pnr
PNR_CONFIG ?= syn/pnr/config.mk
PNR_SDC    ?= syn/pnr/constraints.sdc
PNR_CORES  ?= $(shell nproc)
PNR_EXE    ?= $(shell command -v laypnr)

# The equivalence check reads the slow corner libraries that synthesis read
PNR_EQ_LIBS = $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)

# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------

# $(1) top, $(2) parameters as NAME=VALUE words. Synthesis writes the netlist
# with registers of the source polarity, its inner stages and the reference
# of the equivalence check. The flow then lays out that netlist up to its
# final report, without the merge into GDS, and the checker proves the routed
# netlist against the reference. The verdict file holds the checker's exit
# status, of which only 0 passes.
define PNR_RUN
@name=$(call SYNTH_RUN_NAME,$(1),$(2)); out=$(abspath $(PNR_DIR))/$$name; \
for library in $(PNR_EQ_LIBS); do \
  [ -f $$library ] || { echo "missing library $$library"; exit 2; }; \
done; \
[ -x "$(PNR_EXE)" ] || { echo "layout tool not found"; exit 2; }; \
rm -rf $$out; mkdir -p $$out/syn $$out/ref $$out/flow $$out/eq; \
echo "synthesis of $(1) $(2) in $$out/syn"; \
gatesyn --run-record $$out/syn/run.json tools/synth.tcl \
  top=$(1) list=$(SYNTH_LIST) out=$$out/syn sdc=$(PNR_SDC) threads=$(PNR_CORES) \
  $(addprefix lib=,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(foreach pattern,$(SYNTH_DONT_USE),'dont_use=$(pattern)') \
  $(addprefix param=,$(2)) stages=$$out/ref/stages ref=$$out/ref/ref.v \
  > $$out/syn/synth.log 2>&1 || { echo "synthesis of $(1) failed, see $$out/syn/synth.log"; exit 1; }; \
python3 tools/synth_summary.py --name $$name --log $$out/syn/synth.log --out $$out/syn/summary.txt \
  > /dev/null || exit 1; \
echo "layout of $$name in $$out/flow"; \
(cd $$out/flow && $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(1) DESIGN_NICKNAME=$$name \
  SYNTH_NETLIST_FILES=$$out/syn/$(1).v OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
  $(PNR_FLOW_OPTIONS) \
  ./logs/asap7/$$name/base/6_report.log) \
  > $$out/flow.log 2>&1 || { echo "layout of $$name failed, see $$out/flow.log"; exit 1; }; \
echo "equivalence check of $$name in $$out/eq"; \
python3 tools/eqcheck_job.py --top $(1) --ref $$out/ref/ref.v --stages $$out/ref/stages \
  --netlist $$out/flow/results/asap7/$$name/base/6_final.v $(addprefix --lib ,$(PNR_EQ_LIBS)) \
  --dir $$out/eq || exit 1; \
status=0; (cd $$out/eq && eqcheck --config job.yaml > run.log 2>&1) || status=$$?; \
echo $$status > $$out/eq/verdict; \
echo "equivalence check of $$name exit $$status"; \
[ $$status -eq 0 ]
endef

# -----------------------------------------------------------------------------
# Core netlist for the simulator
# -----------------------------------------------------------------------------

# The cell models run without their specify blocks, from unknown values
NETSIM_OPTIONS := -nospecify

# $(1) output folder, $(2) file list, $(3) parameters as NAME=VALUE words. The
# top is the core with its trace signals as output ports
# (syn/sim/mvd_top_traced.sv), built as by make synth.
define NETSIM_SYNTH
gatesyn --run-record $(1)/run.json tools/synth.tcl \
  top=mvd_top_traced list=$(2) out=$(1) sdc=$(SYNTH_SDC) threads=$(SYNTH_THREADS) \
  $(addprefix lib=,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(foreach pattern,$(SYNTH_DONT_USE),'dont_use=$(pattern)') \
  $(addprefix param=,$(3)) \
  > $(1)/synth.log 2>&1 || { echo "synthesis failed, see $(1)/synth.log"; exit 1; }
endef
