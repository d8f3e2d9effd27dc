# -----------------------------------------------------------------------------
# synth.mk
# Synthesis command lines of the core and its units
# -----------------------------------------------------------------------------

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

# Slow corner (SS) standard cells of one threshold voltage. The macros come
# last because the first library sets the units (ps), while the macro
# libraries are written in ns. They exist at the typical corner only.
SYNTH_VT      ?= RVT
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

SYNTH_CELL_LIBS := \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_AO_$(SYNTH_VT)_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_$(SYNTH_VT)_SS_nldm_220122.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_OA_$(SYNTH_VT)_SS_nldm_211120.lib.gz \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_$(SYNTH_VT)_SS_nldm_220123.lib \
  $(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_$(SYNTH_VT)_SS_nldm_211120.lib.gz

SYNTH_MACRO_LIBS := $(addprefix $(SYNTH_LIB_DIR)/,$(addsuffix .lib,$(MACRO_CELLS)))

# Fractional drive strengths, scan flops and integrated clock gates are
# kept out, as in the layout flow's platform settings.
SYNTH_DONT_USE ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

SYNTH_THREADS ?= 4
SYNTH_SDC     ?= syn/constraints.sdc
SYNTH_LIST    ?= $(RTL_DIR)/mvd_top.f
SYNTH_DIR     ?= $(BUILD_DIR)/syn

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

SYNTH_EMPTY :=
SYNTH_SPACE := $(SYNTH_EMPTY) $(SYNTH_EMPTY)

# Folder name of a run: $(1) top, $(2) parameters as NAME=VALUE words
SYNTH_RUN_NAME = $(subst $(SYNTH_SPACE),_,$(strip $(1) $(subst =,,$(2))))

# $(1) top, $(2) parameters as NAME=VALUE words. The run fails on a missing
# library, on an error of synthesis and on a report that the summary cannot
# read. The macro models are never read: the file list holds none, and the
# macros are linked to their Liberty cells.
define SYNTH_RUN
@out=$(SYNTH_DIR)/$(call SYNTH_RUN_NAME,$(1),$(2)); \
for library in $(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS); do \
  [ -f $$library ] || { echo "missing library $$library"; exit 2; }; \
done; \
rm -rf $$out; mkdir -p $$out; \
echo "synthesis of $(1) $(2) in $$out"; \
gatesyn --run-record $$out/run.json tools/synth.tcl \
  top=$(1) list=$(SYNTH_LIST) out=$$out sdc=$(SYNTH_SDC) threads=$(SYNTH_THREADS) \
  $(addprefix lib=,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  $(foreach pattern,$(SYNTH_DONT_USE),'dont_use=$(pattern)') \
  $(addprefix param=,$(2)) \
  > $$out/synth.log 2>&1; \
status=$$?; \
if [ $$status -ne 0 ]; then \
  echo "synthesis of $(1) failed with status $$status, see $$out/synth.log"; \
  tail -20 $$out/synth.log; exit 1; \
fi; \
python3 tools/synth_summary.py --name $(call SYNTH_RUN_NAME,$(1),$(2)) \
  --log $$out/synth.log --out $$out/summary.txt
endef

# Table of every run in the build folder
SYNTH_TABLE = python3 tools/synth_summary.py --table $(SYNTH_DIR)
