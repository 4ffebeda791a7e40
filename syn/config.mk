# One piece of the min build, named PF_PIECE, with the top module PF_MODULE
# and the netlist PF_NETLIST. The make target that runs the flow sets all three.
export PLATFORM        = asap7
export DESIGN_NAME     = $(PF_MODULE)
export DESIGN_NICKNAME = $(PF_PIECE)

PF_SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export SYNTH_NETLIST_FILES = $(PF_NETLIST)
export SDC_FILE            = $(PF_SYN_DIR)pf_engine.sdc

# MACROS
export ADDITIONAL_LEFS = $(foreach ram,32x46 64x64 128x64,$(PLATFORM_DIR)/lef/fakeregfile_$(ram).lef)
export ADDITIONAL_LIBS = $(foreach ram,32x46 64x64 128x64,$(PLATFORM_DIR)/lib/NLDM/fakeregfile_$(ram).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The FFE's input registers have about 4,000 ports on 1,000 um2 of cells,
# more than the edge of the die can hold at 45% with a pin on every second
# track. That piece takes a larger die and a pin on every track.
ifeq ($(PF_PIECE),pf_ffe_input)
export CORE_UTILIZATION ?= 30
export PLACE_PINS_ARGS  ?= -min_distance 1 -min_distance_in_tracks
endif
# Nearly every input of the adaptation's step and delay lines needs a chain
# of hold buffers, because their clock arrives far later than the hold budget.
# They take a larger die and a second hold repair after the clock tree, which
# stops before the cells fill 45% of the core.
PF_HOLD_HEAVY_PIECES := pf_adapt_step pf_adapt_delay
ifneq ($(filter $(PF_PIECE),$(PF_HOLD_HEAVY_PIECES)),)
export CORE_UTILIZATION ?= 30
export POST_CTS_TCL      = $(PF_SYN_DIR)pf_hold_repair.tcl
endif
# The reset synchronizer is two flops, far less than the power grid's pitch
# of 5.4 um, so it takes a fixed die instead of a utilization.
ifeq ($(PF_PIECE),pf_reset_sync)
export DIE_AREA  = 0 0 12 12
export CORE_AREA = 2 2 10 10
else
export CORE_UTILIZATION ?= 45
endif
export PLACE_DENSITY    ?= 0.60
export CORE_MARGIN      ?= 2

# The phase search's output registers and the two descriptor lines have more
# ports than the edge of the die holds at 45% with a pin on every second
# track, so they take a pin on every track.
PF_PIN_DENSE_PIECES := pf_bps_feed pf_bps_desc_line pf_ffe_desc_line
ifneq ($(filter $(PF_PIECE),$(PF_PIN_DENSE_PIECES)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# HOOKS
export PRE_CTS_TCL           = $(PF_SYN_DIR)pf_time_reset.tcl
export POST_FINAL_REPORT_TCL = $(PF_SYN_DIR)pf_signoff.tcl
