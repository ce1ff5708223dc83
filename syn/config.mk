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

# The FP16 build (PAYLOAD_FP16=1) sets the top's parameter and needs the 256 x 128 macro of
# its store banks
PAYLOAD_FP16 ?= 0

MACROS = fakeram7_256x256 fakeram7_256x32 fakeram7_256x34 fakeram_512x8 fakeregfile_128x64
ifeq ($(PAYLOAD_FP16),1)
MACROS += fakeram_256x128
export VERILOG_TOP_PARAMS = PAYLOAD_FP16 1
endif
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The SRAM units have a fixed core with their macros in two rows, one at the bottom and one
# at the top, and the standard cells in the channels and the band between the rows
ifeq ($(DESIGN_NAME),ath_store)
ifeq ($(PAYLOAD_FP16),1)
# Each row is eight macros, four 256 x 32 and four 256 x 128 (8.36 and 16.72 um wide), 156 um
# with four 14 um channels for the 154-bit bank buses. The rows keep the 36 um band of the
# FP32 store between them.
export DIE_AREA = 0 0 168 214
export CORE_AREA = 5 5 163 209
else
# Each row is eight macros, 222 um with four 14 um channels for the 282-bit bank buses, and
# a 36 um band between the rows. Detailed routing memory grows with the die, and a die of
# 262 x 240 um took it past 12.8 GB.
export DIE_AREA = 0 0 234 214
export CORE_AREA = 5 5 229 209
endif
export MACRO_CHANNEL = 14
export MACRO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/macro_rows.tcl
else ifeq ($(DESIGN_NAME),ath_runmem)
# Each row is one key bank, 112 um with four 14 um channels, and an 80 um band between
export DIE_AREA = 0 0 126 175
export CORE_AREA = 5 5 121 170
export MACRO_CHANNEL = 14
export MACRO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/macro_rows.tcl
else ifeq ($(DESIGN_NAME),ath_hit_store)
# Each row is three register-file tiles, 39 um with one 14 um channel and room for the third
# tile's pins on its right
export DIE_AREA = 0 0 70 100
export CORE_AREA = 5 5 65 95
export MACRO_CHANNEL = 14
export MACRO_PLACEMENT_TCL = $(PROJECT_ROOT)/syn/macro_rows.tcl
# The tiles need 50 ps of hold on their write data at BC, and a path repaired to just above
# zero before routing came out at -5.3 ps after it
export HOLD_SLACK_MARGIN = 20
else
export CORE_UTILIZATION = 40
endif
# The run memory repairs hold with 40 ps. An earlier make pnr-sta dropped every unit's wire
# from its clock port to its tree roots and put its macro write data paths up to 9 ps short
# of the unit's own figures, and the margin was raised then. The layout keeps it.
ifeq ($(DESIGN_NAME),ath_runmem)
export HOLD_SLACK_MARGIN = 40
endif
# The flow repairs hold on global-route parasitics. On ath_ingest's store write port the
# detailed route then took about 27 ps back at BC: with a 20 ps margin the port ended 6.8 to
# 10.7 ps short of its budget in three layouts, so this unit repairs with 40 ps
ifeq ($(DESIGN_NAME),ath_ingest)
export HOLD_SLACK_MARGIN = 40
endif
# The whole block's floorplan leaves the macros to the flow's placer. The hit path units stay
# modules of their own, so the storage report can give the hit path's share (the small hit
# store would be flattened into the top).
ifeq ($(DESIGN_NAME),ath_rsu)
export PDN_TCL = $(PROJECT_ROOT)/syn/pdn.tcl
# At 40% the macro placer left a 1.1 um channel across the core that the grid could not
# repair (PDN-0179), so the block's floorplan is a little larger
export CORE_UTILIZATION = 38
HIT_UNITS = hit_gather hit_store hit_drain
export SYNTH_KEEP_MODULES = $(foreach unit,$(HIT_UNITS),ath_$(unit)$$ath_rsu.u_$(unit))
endif
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The flow's own metrics give only the worst slack over both corners
export POST_FINAL_REPORT_TCL = $(PROJECT_ROOT)/syn/corner_slack.tcl
