# Bernina-NTB on ASAP7 for the OpenROAD flow

BN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= bn_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources and constraints
export VERILOG_FILES ?= $(addprefix $(BN_ROOT)/,$(shell sed 's/\#.*//' $(BN_ROOT)/rtl/bn_top.f))
BN_SDC = $(or $(BN_SDC_$(DESIGN_NAME)),unit.sdc)
BN_SDC_bn_top = constraints.sdc
BN_SDC_bn_ord = ord.sdc
BN_SDC_bn_owed = owed.sdc
export SDC_FILE ?= $(BN_ROOT)/syn/$(BN_SDC)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
# A unit synthesized alone keeps its interface ports, flattened into plain ports
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Memory macros behind bn_ram_1p and bn_rf_2c
BN_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_256x32 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(BN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
# The fakeram and fakeregfile Liberty files have one corner only, so the same file serves both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# Die sides of the units whose pins need a longer edge than their cells
# bn_pm has 2,400 pins, bn_rx 4,648, bn_xlat 2,869 and bn_ord 7,452, at about 10 pin places
# per micron.
BN_DIE_SIDE_bn_ord = 194.4
BN_DIE_SIDE_bn_owed = 21.6
BN_DIE_SIDE_bn_pm = 75.6
BN_DIE_SIDE_bn_rx = 120.96
BN_DIE_SIDE_bn_xlat = 86.4
ifneq ($(BN_DIE_SIDE_$(DESIGN_NAME)),)
export DIE_AREA = 0 0 $(BN_DIE_SIDE_$(DESIGN_NAME)) $(BN_DIE_SIDE_$(DESIGN_NAME))
BN_CORE_END := $(shell awk 'BEGIN { print $(BN_DIE_SIDE_$(DESIGN_NAME)) - 2.16 }')
export CORE_AREA = 2.16 2.16 $(BN_CORE_END) $(BN_CORE_END)
else
export CORE_UTILIZATION ?= 35
endif
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# Place the data array macros of bn_ord by hand
# The macro placer spread them along the die edges, where one clock buffer drove four to nine
# macros across the die. The read clock then reached the macros with 343 ps of skew, and the
# hold buffers that repair added near the macros could not be legally placed.
BN_MACRO_PLACEMENT_bn_ord = $(BN_ROOT)/syn/ord_macros.tcl
ifneq ($(BN_MACRO_PLACEMENT_$(DESIGN_NAME)),)
export MACRO_PLACEMENT_TCL = $(BN_MACRO_PLACEMENT_$(DESIGN_NAME))
endif

# Timing repair
# Every unit repairs hold to 10 ps above its requirement, because routing and extraction after
# the repair took up to 8 ps of hold slack (bn_pm), and a unit repaired to zero ended 0.9 ps
# short at the fast corner (bn_npt). bn_ord takes 20 ps, because routing took up to 13 ps from
# its register file read paths. Port to port paths carry no hold check in a unit alone, so the
# margin pads none of them.
BN_HOLD_MARGIN_bn_ord = 20
export HOLD_SLACK_MARGIN ?= $(or $(BN_HOLD_MARGIN_$(DESIGN_NAME)),10)

# Threads
# Detailed routing takes memory by thread and by pin, and these counts keep each layout within a
# 24 GB machine with nothing else running. A NUM_CORES given to make overrides them.
BN_CORES_bn_ord = 2
BN_CORES_bn_npt = 3
BN_CORES_bn_regs = 4
BN_CORES_bn_rx = 4
BN_CORES_bn_tx = 6
ifneq ($(BN_CORES_$(DESIGN_NAME)),)
export NUM_CORES ?= $(BN_CORES_$(DESIGN_NAME))
endif
