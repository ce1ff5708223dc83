# OpenROAD flow configuration for the block (make synth) and each unit (make pnr) on ASAP7
export PLATFORM = asap7
# make pnr sets DESIGN_NAME to one unit at a time
export DESIGN_NAME ?= ath_rsu
export DESIGN_NICKNAME = ath_rsu

export PROJECT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell cat $(PROJECT_ROOT)/rtl/ath_rsu.f))
export SDC_FILE = $(PROJECT_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# ABC fails on the flattened block, so each unit is mapped on its own
export SYNTH_HIERARCHICAL = 1
export ADDER_MAP_FILE =

MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram_512x8 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
# The store and the run memory are mostly SRAM macros with wide buses between them, and
# at 40% the run memory's clock buffers found no room between the macros
ifneq ($(filter $(DESIGN_NAME),ath_store ath_runmem),)
export CORE_UTILIZATION = 25
endif
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The flow's own metrics give only the worst slack over both corners
export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/corner_slack.tcl
