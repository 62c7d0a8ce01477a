PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# DESIGN
# PNR_UNIT names the module laid out, the full build (bnq_top, bnq_tc_top) or one of its units.
PNR_UNIT ?= bnq_top
PNR_WORK ?= $(PROJECT_DIR)/build/pnr/$(PNR_UNIT)
export DESIGN_NAME = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)
export PLATFORM = asap7
export WORK_HOME = $(PNR_WORK)

export VERILOG_FILES := $(addprefix $(PROJECT_DIR)/,$(filter %.v,$(shell cat $(PROJECT_DIR)/rtl/bnq_stream.f $(PROJECT_DIR)/rtl/bnq_tc.f)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl/include
export SDC_FILE = $(PROJECT_DIR)/syn/bnq.sdc

# MACROS
# The file lists are read once, as simple variables, because every shell call of the flow expands
# its exported variables again.
BNQ_MACROS := $(basename $(notdir $(shell cat $(PROJECT_DIR)/rtl/bnq_macros.f)))
export ADDITIONAL_LEFS = $(foreach macro,$(BNQ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BNQ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
PNR_MACRO_HALO ?= 2 2
export MACRO_PLACE_HALO = $(PNR_MACRO_HALO)
# Each macro is moved by less than a track so that the router reaches its side pins along their own
# layer and never lands a via on them beside the macro's power stripes.
export POST_MACRO_PLACE_TCL = $(PROJECT_DIR)/syn/pnr_macro_pins.tcl
# The track of that layer that still runs over the macro beside its pins is blocked once the power
# grid is in, so that no via lands between the pins and the macro's power stripe ends.
export POST_PDN_TCL = $(PROJECT_DIR)/syn/pnr_macro_tracks.tcl
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
PNR_UTILIZATION ?= 40
export CORE_UTILIZATION = $(PNR_UTILIZATION)
export PLACE_DENSITY = 0.60

# HOLD
export POST_CTS_TCL = $(PROJECT_DIR)/syn/pnr_hold.tcl
PNR_HOLD_MARGIN ?= 0
export HOLD_SLACK_MARGIN = $(PNR_HOLD_MARGIN)

# REPORTS
# The final report step also writes the sign-off figures that syn/pnr_check.py reads.
export POST_FINAL_REPORT_TCL = $(PROJECT_DIR)/syn/pnr_signoff.tcl
