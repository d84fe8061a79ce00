# OpenROAD flow configuration for mh_d2d and mh_lane_repair on ASAP7

export PLATFORM = asap7
# The block, or one unit of it laid out alone. BLOCK=lane selects the lane
# repair block instead of the adapter.
ifeq ($(BLOCK),lane)
export DESIGN_NAME ?= mh_lane_repair
endif
export DESIGN_NAME ?= mh_d2d
export DESIGN_NICKNAME = $(DESIGN_NAME)

export PROJECT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Sources are read from RTL_ROOT/rtl, which syn/synth.sh sets to its snapshot
export RTL_ROOT ?= $(PROJECT_DIR)
FILE_LIST = mh_d2d.f
ifneq ($(filter mh_lane_%,$(DESIGN_NAME)),)
FILE_LIST = mh_lane_repair.f
endif
export VERILOG_FILES = $(addprefix $(RTL_ROOT)/,$(shell grep -v '^\s*$$' $(RTL_ROOT)/rtl/$(FILE_LIST)))
export SDC_FILE = $(PROJECT_DIR)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Unit parameters as the block sets them. A crossing alone is run with the
# 271-bit mh_tx_slot_t, the wider of its two slots (mh_rx_slot_t has 267 bits),
# and KIND 0 is the message channel, 1 the stream.
KIND ?= 0
ifeq ($(DESIGN_NAME),mh_xing)
export VERILOG_TOP_PARAMS = WIDTH 271
endif
ifeq ($(DESIGN_NAME),mh_chan)
export VERILOG_TOP_PARAMS = KIND $(KIND)
endif

# BEATS reduces the buffer or queue depth of a unit run below the block's own:
# the receive buffer alone, each receive buffer of mh_unpack, or each transmit
# queue of mh_pack
ifneq ($(BEATS),)
ifeq ($(DESIGN_NAME),mh_unpack_rxbuf)
export VERILOG_TOP_PARAMS = BEATS $(BEATS)
endif
ifeq ($(DESIGN_NAME),mh_unpack)
export VERILOG_TOP_PARAMS = BUFFER_BEATS $(BEATS)
endif
ifeq ($(DESIGN_NAME),mh_pack)
export VERILOG_TOP_PARAMS = QUEUE_BEATS $(BEATS)
endif
endif

# The lane repair block takes SPARE_LANES, and its units the lane count
SPARE_LANES ?= 2
ifeq ($(DESIGN_NAME),mh_lane_repair)
export VERILOG_TOP_PARAMS = SPARE_LANES $(SPARE_LANES)
endif
ifneq ($(filter $(DESIGN_NAME),mh_lane_tx mh_lane_rx mh_lane_deskew mh_lane_vote mh_lane_eval \
    mh_lane_train mh_lane_regs),)
export VERILOG_TOP_PARAMS = LANES $(shell echo $$((16 + $(SPARE_LANES))))
endif

# Replay buffer macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
MACRO_WC_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
MACRO_BC_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib

# The lane aligner is hardened on its own, and mh_lane_rx places it once per
# lane as a macro, because mh_lane_rx with its aligners is past the cell limit.
# The aligner routes up to M5 and brings its supply out on M5, so that the
# parent's M6 straps reach it. ALIGN_MACRO names the aligner's abstract views,
# the LEF and one Liberty model per corner, without their suffixes.
ifeq ($(DESIGN_NAME),mh_lane_align)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif
# The aligner's source stays out of the mh_lane_rx run, because the front end
# would give the black box the parameters of its body. Without ALIGN_MACRO,
# mh_lane_rx is synthesized with its aligners, as in make synth-units.
ifeq ($(DESIGN_NAME)$(if $(ALIGN_MACRO),x),mh_lane_rxx)
export VERILOG_FILES := $(filter-out %/mh_lane_align.sv,$(VERILOG_FILES))
export ADDITIONAL_LEFS += $(ALIGN_MACRO).lef
MACRO_WC_LIBS += $(ALIGN_MACRO)_WC.lib
MACRO_BC_LIBS += $(ALIGN_MACRO)_BC.lib
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
endif

# Corners
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LIBS = $(MACRO_WC_LIBS)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(MACRO_WC_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(MACRO_BC_LIBS)

# Each replay RAM macro has over 500 pins on one edge. With a 2 um halo the
# placer set a macro against the core edge and global routing overflowed in
# the channel beside it, so leave room for the pins to escape.
export MACRO_PLACE_HALO = 8 8
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

# The flow repairs hold after global routing but not after detailed routing,
# which left a replay-RAM data pin of mh_retry 6.8 ps below zero at BC with no
# margin and 1.0 ps below with 20 ps, so repair to a margin that the detailed
# route cannot use up. At 60 ps the clock-tree step of mh_chan ran out of hold
# buffers, so only mh_retry takes the larger margin.
export HOLD_SLACK_MARGIN = 20
ifeq ($(DESIGN_NAME),mh_retry)
export HOLD_SLACK_MARGIN = 60
endif
export PRE_CTS_TCL = $(PROJECT_DIR)/syn/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_DIR)/syn/repair.tcl

export CORE_UTILIZATION = 40

# The lane repair block and its units keep 40%. The pin placer sets pins two
# tracks apart on M4 and M5 (0.096 um), so the 2,309 ports of the block with
# two spare lanes need 222 um of die edge, a 56 um square. At 40% the block's
# cells make a die of about 160 um a side, and no lane unit alone fills more
# than half of its edge slots, so the logic sizes the die rather than the pins.

# These units have more ports than their logic needs die edge for, so a run of
# one of them alone spreads out until its pins fit on the edge
ifneq ($(filter $(DESIGN_NAME),mh_lctl mh_probe),)
export CORE_UTILIZATION = 2
endif

# mh_lane_rx places 18 aligner macros of 28 um a side, whose pins need no more
# than a 2 um halo. With the 8 um halo and 40%, the core could
# not hold them, and macro placement stopped with MPL-0003. The utilization
# counts the macros, which with their halos cover about half of the core at
# 50%. At 25% the die was twice as large, and its detailed routing took 13 GB.
# The supply ring on M5 and M6 is 1.7 um wide from the core edge, which the
# default 1 um core margin cannot hold (PDN-0351).
ifeq ($(DESIGN_NAME),mh_lane_rx)
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION = 50
export CORE_MARGIN = 2.5
endif
export PLACE_DENSITY = 0.55
