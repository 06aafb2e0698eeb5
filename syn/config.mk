# Besra-NPU layout on ASAP7 with the OpenROAD flow: one config for every run.
# Without BNP_UNIT it is the whole pnr build (4 lanes by 8 streams), which make gate
# synthesizes. That build maps to about a million cells, past the 40,000 cells the
# flow routes whole (Requirements, Verification and sign-off), so make pnr lays out
# each unit on its own, BNP_UNIT=<unit>, at the proof size of the package (2 lanes,
# streams, tenants, slots, layers and frames), with its interface ports flattened to
# plain ports.
BNP_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
BNP_UNIT ?=

export PLATFORM = asap7

# Sources and defines
export VERILOG_FILES = $(addprefix $(BNP_ROOT)/,$(filter %.sv,$(shell cat $(BNP_ROOT)/rtl/full.f)))
export SDC_FILE = $(BNP_ROOT)/syn/constraint.sdc
ifeq ($(BNP_UNIT),)
export DESIGN_NAME = bnp_top
export DESIGN_NICKNAME ?= bnp_pnr
export VERILOG_DEFINES ?= -DBNP_PNR -DBNP_ASAP7_MACROS
else
export DESIGN_NAME = bnp_$(BNP_UNIT)
export DESIGN_NICKNAME = bnp_$(BNP_UNIT)
export VERILOG_DEFINES = -DBNP_FORMAL -DBNP_ASAP7_MACROS
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
# An array below the smallest macro depth stays in flops at the proof size, up to
# 8,192 bits.
export SYNTH_MEMORY_MAX_BITS = 8192
# The scheduler and the DMA unit have over 6,000 pins, more than a die sized by
# utilization has places for at the default spacing of two tracks.
ifneq ($(filter $(BNP_UNIT),sched dma),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
endif

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Keep the hierarchy of the whole build, so that ABC maps one module at a time. ABC runs
# out of memory on the flat full-size design, and the pnr build keeps every per-tenant
# table at its full 16 tenants. A unit alone is mapped flat.
ifeq ($(BNP_UNIT),)
export SYNTH_HIERARCHICAL = 1
endif

# Map with ABC's area script, because the speed script takes far longer on the
# full-size units. Its paths are somewhat slower than the speed script's.
export ABC_AREA = 1

# RAM macros
BNP_MACROS = fakeram7_64x256 fakeram7_128x64 fakeram7_256x256 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach macro,$(BNP_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BNP_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Blocks
# The activation, DMA and weight decoder units are too large for one run, so their
# largest modules are laid out as units of their own and placed in them as macros.
# BNP_BLOCK_HOME holds the run of each block in a folder named after it, as
# make pnr-<block> leaves it.
BNP_SUB_BLOCKS = act_lane dma_wfeed dma_wrport wdec_unpack wdec_queue
BNP_BLOCKS_act = act_lane
BNP_BLOCKS_dma = dma_wfeed dma_wrport
BNP_BLOCKS_wdec = wdec_unpack wdec_queue
BNP_BLOCKS = $(BNP_BLOCKS_$(BNP_UNIT))
BNP_BLOCK_HOME ?=
bnp_block_results = $(BNP_BLOCK_HOME)/$(1)/results/asap7/bnp_$(1)/base

# A block keeps to M5 and below and brings its power up on M5 stripes, so the
# parent's M6 straps pass over it and connect to them.
ifneq ($(filter $(BNP_UNIT),$(BNP_SUB_BLOCKS)),)
export PDN_TCL = $(BNP_ROOT)/syn/pdn_block.tcl
export MAX_ROUTING_LAYER = M5
endif

# The abstract of a block is its LEF and a timing model per corner. The RTL of the
# block is cut out of the parent's synthesis by syn/blocks.tcl, so its model is kept
# out of ADDITIONAL_LIBS and each corner reads only its own.
ifneq ($(BNP_BLOCKS),)
ifeq ($(BNP_BLOCK_HOME),)
$(error BNP_BLOCK_HOME must name the folder of the runs of $(BNP_BLOCKS))
endif
export BNP_BLOCK_MODULES = $(addprefix bnp_,$(BNP_BLOCKS))
export SYNTH_CANONICALIZE_TCL = $(BNP_ROOT)/syn/blocks.tcl
BNP_BLOCK_LEFS = $(foreach block,$(BNP_BLOCKS),$(call bnp_block_results,$(block))/bnp_$(block).lef)
BNP_BLOCK_WC_LIBS = $(foreach block,$(BNP_BLOCKS),$(call bnp_block_results,$(block))/bnp_$(block)_WC.lib)
BNP_BLOCK_BC_LIBS = $(foreach block,$(BNP_BLOCKS),$(call bnp_block_results,$(block))/bnp_$(block)_BC.lib)
BNP_BLOCK_ABSTRACT = $(BNP_BLOCK_LEFS) $(BNP_BLOCK_WC_LIBS) $(BNP_BLOCK_BC_LIBS)
export ADDITIONAL_LEFS += $(BNP_BLOCK_LEFS)
export ADDITIONAL_GDS = $(foreach block,$(BNP_BLOCKS),$(call bnp_block_results,$(block))/6_final.gds)
export PDN_TCL = $(BNP_ROOT)/syn/pdn_parent.tcl
endif

# Corners
# The fakeram views come in one corner only, so the same macro timing is used at WC and BC.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(BNP_BLOCK_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(BNP_BLOCK_BC_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 2 2
export PLACE_DENSITY = 0.60

# The scheduler's 9,262 pins need a die about 111 um on a side, even one track apart,
# which 35% utilization does not give.
ifeq ($(BNP_UNIT),sched)
export CORE_UTILIZATION = 27
endif

# The decoder's unpack block keeps its 3,138 pins two tracks apart, because one track
# apart gives M4 and M5 spacing violations between neighbouring pins at the die edge.
# Two tracks need a die about 80 um on a side.
ifeq ($(BNP_UNIT),wdec_unpack)
export CORE_UTILIZATION = 18
endif

# The weight decoder's macro placer puts the unpack block, which has pins on every
# edge, against the die edge, where global routing cannot clear its pins. So its
# RAMs and blocks are placed by hand, the unpack block in the middle.
ifeq ($(BNP_UNIT),wdec)
export MACRO_PLACEMENT_TCL = $(BNP_ROOT)/syn/wdec_macros.tcl
export MACRO_PLACE_HALO = 10 10
# Rows stop 6 um from a block, so that its pin wires spread out clear of cells.
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 6
endif

# The activation unit's row inputs land beside its lanes, and their input and hold
# buffers need more rows between a lane and the die edge than a 2 um halo leaves.
ifeq ($(BNP_UNIT),act)
export MACRO_PLACE_HALO = 10 10
endif

# The global router of this OpenROAD release aborts with GRT-0183 (heap underflow in 3D
# maze routing) on this block in the hold repair after global routing, at both thread
# counts and placement densities tried. The block skips that repair, and hold is
# repaired in CTS and on the routed wires.
ifeq ($(BNP_UNIT),wdec_queue)
export SKIP_INCREMENTAL_REPAIR = 1
endif

# The write port's RAMs go in two columns at the die sides with their pins facing
# the cells in the middle, because the macro placer leaves their pin edges in
# congestion that global routing cannot clear.
ifeq ($(BNP_UNIT),dma_wrport)
export MACRO_PLACEMENT_TCL = $(BNP_ROOT)/syn/wrport_macros.tcl
# Pins only between the RAM columns, one track apart for the 1,312 of them to fit.
export PRE_IO_PLACEMENT_TCL = $(BNP_ROOT)/syn/wrport_pins.tcl
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
# Rows stop 8 um from a RAM so that its pin wires spread out clear of cells.
export MACRO_ROWS_HALO_X = 8
# A core at least three RAMs high, and no wider than the cells need.
export CORE_UTILIZATION = 60
export CORE_ASPECT_RATIO = 1.3
endif

# The DMA unit's three blocks go in one column, because the macro placer puts the
# pin-heavy edge of a write port against the die edge, where global routing cannot
# clear the congestion.
ifeq ($(BNP_UNIT),dma)
export MACRO_PLACEMENT_TCL = $(BNP_ROOT)/syn/dma_macros.tcl
# Rows stop 6 um from a block, so that its pin wires spread out clear of cells.
export MACRO_ROWS_HALO_X = 6
export MACRO_ROWS_HALO_Y = 6
# A core tall enough for the column with channels, and wide enough for the read ports.
export CORE_UTILIZATION = 33
export CORE_ASPECT_RATIO = 1.9
# The 512 read data registers sit in a dense bank by the R pins, more sinks than the
# nearest ends of the register H-tree take at the default branch balance, so their leaf
# buffers hang off distant branches and get the clock late at BC. A looser balance, with
# branch points placed without detours around the blocks, keeps that hold skew down.
# CTS_ARGS replaces the flow's own arguments, so its two defaults are given again.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -no_obstruction_aware \
  -clustering_unbalance_ratio 0.95
endif

# Timing repair
# Hold is repaired to 10 ps above zero, because the repair sees estimated wires and the
# routed ones can take a few picoseconds back. Sign-off checks hold against zero.
export HOLD_SLACK_MARGIN = 10

# Hold is repaired once more on the routed wires, between the routing and fill steps
# (syn/route_hold.tcl, run by make pnr-UNIT). The flow drops HOLD_SLACK_MARGIN in its
# routing steps, so the margin is passed on by a name of ours.
export BNP_ROUTE_HOLD_MARGIN = $(HOLD_SLACK_MARGIN)
