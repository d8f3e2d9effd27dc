# -----------------------------------------------------------------------------
# config.mk
# Layout settings of one unit on ASAP7 at 425 MHz
# -----------------------------------------------------------------------------

# The unit, its nickname (module and parameters) and its netlist are given on
# the command line. Every other setting is common to all units.

export PLATFORM              = asap7
export DESIGN_NAME          ?= mvd_csr
export DESIGN_NICKNAME      ?= $(DESIGN_NAME)
export SDC_FILE              = $(dir $(DESIGN_CONFIG))constraints.sdc
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))corner_report.tcl

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------

# Setup is repaired at the slow corner and hold at both. The macros are
# modelled at the typical corner only, so their libraries serve each corner.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------

# Every macro of the RAM wrappers is listed, whether the unit holds it or not.
# The register file abstracts are copies whose M4 obstruction covers the whole
# macro (macro_lef.py). The platform's leave a 0.1 um strip along each side in
# which no wire fits beside the macro's power straps, and the router left over
# 4,000 violations there on mvd_scalar. The copies are written at parse time
# into the run folder, before the platform folder is known, so its default
# place is named here.
MACRO_LEF_SOURCE := $(or $(PLATFORM_HOME),$(FLOW_HOME)/platforms)/$(PLATFORM)/lef
REGFILE_LEFS     := $(shell python3 $(dir $(DESIGN_CONFIG))macro_lef.py \
  --out $(CURDIR)/macro_lef $(wildcard $(MACRO_LEF_SOURCE)/fakeregfile_*.lef))
ifeq ($(REGFILE_LEFS),)
  $(error no register file abstracts written from $(MACRO_LEF_SOURCE))
endif

export ADDITIONAL_LEFS  = $(wildcard $(PLATFORM_DIR)/lef/fakeram7_*.lef) $(REGFILE_LEFS)
export ADDITIONAL_LIBS  = $(wildcard $(PLATFORM_DIR)/lib/NLDM/fakeram7_*.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_*.lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------

export CORE_UTILIZATION  ?= 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY     ?= 0.60

# Units with wide buses have more pins than cells can surround, so the pins
# take every track of their layers rather than every second one
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------

# Setup and hold are repaired with margins, because the repair works on
# estimated wires and the slack after routing and extraction came out up to
# 7 ps lower on a port-to-port path of mvd_fetch.
export HOLD_SLACK_MARGIN  = 10
export SETUP_SLACK_MARGIN = 30
export TNS_END_PERCENT    = 100

# -----------------------------------------------------------------------------
# Final report
# -----------------------------------------------------------------------------

# The static IR drop analysis is left out. It is none of the checks of these
# runs, and it took minutes of the final report on a loaded machine.
export PWR_NETS_VOLTAGES =
export GND_NETS_VOLTAGES =
