# Besra-NPU pnr build (4 lanes by 8 streams), whole flow on ASAP7
BNP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME = bnp_top
export DESIGN_NICKNAME ?= bnp_pnr

# Sources and defines
export VERILOG_FILES = $(addprefix $(BNP_ROOT)/,$(filter %.sv,$(shell cat $(BNP_ROOT)/rtl/full.f)))
export VERILOG_DEFINES ?= -DBNP_PNR -DBNP_ASAP7_MACROS
export SDC_FILE = $(BNP_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Map each unit on its own. ABC ran out of memory on the flat full-size design, and
# the pnr build keeps every per-tenant table at its full 16 tenants.
export SYNTH_HIERARCHICAL = 1

# Map with ABC's area script. The speed script had not finished mapping the
# full-size activation unit alone (330,000 gates) after 15 minutes here, while the
# area script took 8. Expect its paths to be somewhat slower than the speed script's.
export ABC_AREA = 1

# RAM macros
BNP_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x256
export ADDITIONAL_LEFS = $(foreach macro,$(BNP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BNP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
# The fakeram views come in one corner only, so the same macro timing is used at WC and BC.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.60
