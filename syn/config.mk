# Bernina-NTB on ASAP7 for the OpenROAD flow

BN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= bn_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources and constraints
export VERILOG_FILES ?= $(addprefix $(BN_ROOT)/,$(shell sed 's/\#.*//' $(BN_ROOT)/rtl/bn_top.f))
export SDC_FILE ?= $(BN_ROOT)/syn/$(if $(filter bn_top,$(DESIGN_NAME)),constraints.sdc,unit.sdc)

# Synthesis
export SYNTH_HDL_FRONTEND = slang
# A unit synthesized alone keeps its interface ports, flattened into plain ports
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Memory macros behind bn_ram_1p
BN_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(BN_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
# The fakeram Liberty files have one corner only, so the same file serves both.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
# bn_pm has few cells but about 2,400 pins, so its die is sized for the pins.
ifeq ($(DESIGN_NAME),bn_pm)
export DIE_AREA = 0 0 75.6 75.6
export CORE_AREA = 2.16 2.16 73.44 73.44
else
export CORE_UTILIZATION ?= 35
endif
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2
