# Canterbury-EU layout settings, one unit or top at a time

CEU_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export PLATFORM = asap7
export DESIGN_NAME ?= ceu_ctrl
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Netlist from synthesis, with the project's constraints
export SYNTH_NETLIST_FILES ?= $(CEU_HOME)/build/syn/$(DESIGN_NICKNAME)/$(DESIGN_NICKNAME).v
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(CEU_HOME)/syn/ceu.sdc

# Slow corner for optimisation, slow and fast corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind the wrappers
CEU_MACROS = fakeram7_256x32 fakeram7_128x64 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(CEU_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(CEU_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
# Macro channels
# A 2 um halo packed the hold buffers and pin wires of macro-heavy units into
# the gaps beside the macro pins, so the halo is wider to give them rows.
export MACRO_PLACE_HALO = 8 8
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
# The units have wide ports for their size, so the core is kept sparse and
# pins may take every track, to give the pin placer enough edge.
export CORE_UTILIZATION ?= 40

# Pin-bound units
# The issue stage has 10,271 port bits, the address unit 8,450 and the
# collector's pipe feed 14,815, more than the edge of a 40 % core holds, so
# their cores are sparser.
ifeq ($(DESIGN_NICKNAME),ceu_issue)
export CORE_UTILIZATION = 6
endif
ifeq ($(DESIGN_NICKNAME),ceu_opcoll_feed)
export CORE_UTILIZATION = 3
endif
ifeq ($(DESIGN_NICKNAME),ceu_lsu_agu)
export CORE_UTILIZATION = 20
endif
# The return unit left router faults (spacing, shorts, end of line) in a
# 40 % core, so its core is as sparse as the address unit's
ifeq ($(DESIGN_NICKNAME),ceu_lsu_ret)
export CORE_UTILIZATION = 20
endif
# The SLM's 64 bank macros with their halos take about 90,000 um2, more
# than a 40 % core of its area holds
ifeq ($(DESIGN_NICKNAME),ceu_lsu_slm)
export CORE_UTILIZATION = 25
endif
# The whole L1's 60 macros stand in pairs with every pin edge on a channel
ifeq ($(DESIGN_NICKNAME),ceu_lsu_l1)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50
export MACRO_PLACEMENT_TCL = $(CEU_HOME)/syn/pnr/l1_macros.tcl
export MACRO_ROWS_HALO_X = 5
export MACRO_ROWS_HALO_Y = 2
endif
# The reduced L1 keeps 58 of the 60 macros with about two thirds of the
# cells, so its core is sparser to hold the same macro field with its
# channels. Its miss payload fits in flops.
ifeq ($(DESIGN_NICKNAME),ceu_lsu_l1_small)
export CORE_UTILIZATION = 20
export PLACE_DENSITY = 0.50
export MACRO_PLACEMENT_TCL = $(CEU_HOME)/syn/pnr/l1_macros.tcl
export MACRO_ROWS_HALO_X = 5
export MACRO_ROWS_HALO_Y = 2
endif
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# Setup repair of the operand collector
# Its outputs to the pipes end within a few picoseconds of their budget in the
# synthesis estimate, so setup repair aims past zero to leave room for the
# hold buffers that follow it.
ifeq ($(DESIGN_NICKNAME),ceu_opcoll)
export SETUP_SLACK_MARGIN = 50
endif

# Hold repair keeps a margin for the change from estimated to extracted wires
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(CEU_HOME)/syn/pnr/post_cts.tcl
