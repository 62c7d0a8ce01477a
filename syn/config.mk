PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# DESIGN
export DESIGN_NAME = bnq_top
export DESIGN_NICKNAME = bnq
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(PROJECT_DIR)/,$(filter %.v,$(shell cat $(PROJECT_DIR)/rtl/bnq_stream.f)))
export VERILOG_INCLUDE_DIRS = $(PROJECT_DIR)/rtl/include
export SDC_FILE = $(PROJECT_DIR)/syn/bnq.sdc

# MACROS
BNQ_MACROS = $(basename $(notdir $(shell cat $(PROJECT_DIR)/rtl/bnq_macros.f)))
export ADDITIONAL_LEFS = $(foreach macro,$(BNQ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BNQ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
