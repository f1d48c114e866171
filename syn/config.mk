# LAYOUT UNIT
# PNR_UNIT names the block: "small" for the whole small top, otherwise the unit
# suffix of an lvt_ module (front, stamp, regs, tree, seq, bist, or a part of the
# slot such as bitrec_cand or dec_async).
PNR_UNIT ?= stamp
ifndef PNR_ROOT
PNR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
endif

export PLATFORM = ihp-sg13g2
export DESIGN_NICKNAME = $(PNR_UNIT)
export DESIGN_NAME := $(if $(filter small,$(PNR_UNIT)),lvt_top_small,lvt_$(PNR_UNIT))

# SOURCES
# The small build's file list, read as it is.
export VERILOG_FILES := $(addprefix $(PNR_ROOT)/,$(filter %.sv,$(shell cat $(PNR_ROOT)/rtl/small.f)))
export VERILOG_INCLUDE_DIRS = $(PNR_ROOT)/rtl
export SDC_FILE = $(PNR_ROOT)/syn/pnr.sdc

# Small-build parameters. A unit gets those that its own module declares.
SMALL_PARAMS := NUM_CHANNELS=4 SPC=8 NUM_SLOTS=2 NUM_STATES=4 NUM_COUNTERS=2 NUM_TIMERS=1 \
  NUM_CONDITIONS=4 DECISION_LANES=2
PNR_SOURCE := $(PNR_ROOT)/rtl/$(DESIGN_NAME).sv
ifneq ($(DESIGN_NAME),lvt_top_small)
export VERILOG_TOP_PARAMS := $(foreach param,$(SMALL_PARAMS),$(if $(shell grep -Eqs \
  'parameter[^=]*\<$(firstword $(subst =, ,$(param)))\>' $(PNR_SOURCE) && echo yes),$(subst =, ,$(param))))
endif

# Neither slang nor the flow writes the top parameters to the Yosys log, so the
# make that reads the sources prints them ahead of it.
ifneq ($(filter do-yosys-canonicalize,$(MAKECMDGOALS)),)
$(info Synthesis of $(DESIGN_NAME) with parameters: $(or $(strip $(VERILOG_TOP_PARAMS)),none))
endif

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096

# FLOORPLAN
# IHP's power ring needs a core of at least 100 um placed 20 um inside the die.
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 20
export PLACE_DENSITY ?= 0.60

# The control blocks of the top and of the slot are mostly multiplexers, with three
# pins for every bit they select, so their cores are sized for the pins rather than for
# the cells. At the placer's default of two tracks between pins the 3,481 pins of the
# top block need a die perimeter of about 3,340 um. In the slot block the buffers that
# the floorplan puts on its 450 ports, with their padding, took 101% of a core at 40%.
ifeq ($(PNR_UNIT),top_ctrl)
export CORE_UTILIZATION = 3
endif
ifeq ($(PNR_UNIT),slot_ctrl)
export CORE_UTILIZATION = 15
endif

# In the bit timing constants the resizer of timing-driven global placement stops with
# RSZ-2008 on a flop output of wide fanout, so that unit is placed without it. Repair
# after placement still times every path.
ifeq ($(PNR_UNIT),bitrec_time)
export GPL_TIMING_DRIVEN = 0
endif

# The sequencer's incremental global routing after antenna repair stopped on
# congestion at 40% utilization, so it gets a larger core and a lower density.
ifeq ($(PNR_UNIT),seq)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
endif

# The bit timing loop stopped global routing on congestion (GRT-0116) at 40%
# utilization, so it gets the same larger core and lower density. Its repair after
# global routing aims for 0.3 ns of setup slack rather than 0, because that slack came
# out at 0.016 ns and the parasitics of detailed routing may take it. This is a
# tighter target for the repair, and the check is still slack against zero.
ifeq ($(PNR_UNIT),bitrec_nco)
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.45
export SETUP_SLACK_MARGIN = 0.3
endif

# The bit recovery control block is mostly flops that take unit inputs directly, and
# its hold repair needs more delay cells than the resizer's default cap allows.
ifeq ($(PNR_UNIT),bitrec_ctrl)
export PRE_CTS_TCL = $(PNR_ROOT)/syn/pnr_hold.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PNR_ROOT)/syn/pnr_hold.tcl
endif

# PLACEMENT
# One free site on each side of every cell. Register banks placed abutted left too few
# Metal2 access points between neighbouring pins, and the detailed router did not
# converge on them. At 40% utilization the padded cells stay under the placement density.
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 1
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 1

# TIMING
export CORNERS = slow fast
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# ROUTE AND FILL
export FASTROUTE_TCL = $(PNR_ROOT)/syn/pnr_fastroute.tcl
# Decap cells break rule M1.b in the kit's DRC deck, so filling uses fill cells only.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
export NUM_CORES ?= 1
export POST_FINAL_REPORT_TCL = $(PNR_ROOT)/syn/pnr_corners.tcl
